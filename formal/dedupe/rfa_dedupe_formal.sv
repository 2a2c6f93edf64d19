// Formal wrapper for rfa_dedupe: no sequence executes twice and the pool is never lost.
module rfa_dedupe_formal (
    input wire         clk,
    input wire         rst_n,
    input wire         dq_valid,
    input wire [  6:0] dq_rid,
    input wire [  7:0] dq_seq,
    input wire [  7:0] dq_ack,
    input wire         dq_ack_only,
    input wire         dq_commit_new,
    input wire         dq_commit_replay,
    input wire         rs_cap_valid,
    input wire [  6:0] rs_cap_rid,
    input wire [  7:0] rs_cap_seq,
    input wire [  7:0] rs_cap_pool,
    input wire [  2:0] rs_cap_status,
    input wire [127:0] rs_cap_value,
    input wire         rs_cancel_valid,
    input wire [  6:0] rs_cancel_rid,
    input wire [  7:0] rs_cancel_seq,
    input wire [  7:0] rs_cancel_pool,
    input wire         rs_rpl_ready
);

  localparam [1:0] CLASS_NEW = 2'd0;
  localparam [1:0] CLASS_REPLAY = 2'd2;
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_IN_FLIGHT = 2'd1;
  localparam [1:0] SLOT_DONE = 2'd2;
  localparam integer RESERVE = 64;

  wire [  1:0] dd_class;
  wire         dd_pool_ok;
  wire [  7:0] dd_pool_idx;
  wire         dd_ack_err;
  wire         dd_rpl_room;
  wire         dd_cap_ready;
  wire         dd_rpl_valid;
  wire [  6:0] dd_rpl_rid;
  wire [  7:0] dd_rpl_seq;
  wire [  2:0] dd_rpl_status;
  wire [127:0] dd_rpl_value;
  wire [  1:0] dd_ce;
  wire [  1:0] dd_ue;
  wire [  8:0] dd_syndrome0;
  wire [  8:0] dd_syndrome1;
  wire [  7:0] dd_err_row;

  rfa_dedupe u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .dq_valid        (dq_valid),
      .dq_rid          (dq_rid),
      .dq_seq          (dq_seq),
      .dq_ack          (dq_ack),
      .dq_ack_only     (dq_ack_only),
      .dq_commit_new   (dq_commit_new),
      .dq_commit_replay(dq_commit_replay),
      .dd_class        (dd_class),
      .dd_pool_ok      (dd_pool_ok),
      .dd_pool_idx     (dd_pool_idx),
      .dd_ack_err      (dd_ack_err),
      .dd_rpl_room     (dd_rpl_room),
      .rs_cap_valid    (rs_cap_valid),
      .rs_cap_rid      (rs_cap_rid),
      .rs_cap_seq      (rs_cap_seq),
      .rs_cap_pool     (rs_cap_pool),
      .rs_cap_status   (rs_cap_status),
      .rs_cap_value    (rs_cap_value),
      .dd_cap_ready    (dd_cap_ready),
      .rs_cancel_valid (rs_cancel_valid),
      .rs_cancel_rid   (rs_cancel_rid),
      .rs_cancel_seq   (rs_cancel_seq),
      .rs_cancel_pool  (rs_cancel_pool),
      .dd_rpl_valid    (dd_rpl_valid),
      .dd_rpl_rid      (dd_rpl_rid),
      .dd_rpl_seq      (dd_rpl_seq),
      .dd_rpl_status   (dd_rpl_status),
      .dd_rpl_value    (dd_rpl_value),
      .rs_rpl_ready    (rs_rpl_ready),
      .dd_ce           (dd_ce),
      .dd_ue           (dd_ue),
      .dd_syndrome0    (dd_syndrome0),
      .dd_syndrome1    (dd_syndrome1),
      .dd_err_row      (dd_err_row)
  );

  // RESET AT START
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // DUT STATE
  wire [2047:0] slot_state = u_dut.slot_state_reg;
  wire [1023:0] base = u_dut.base_reg;
  wire [ 255:0] pool_free = u_dut.pool_free_reg;
  wire [1791:0] owner_rid = u_dut.owner_rid_reg;
  wire [ 767:0] owner_slot = u_dut.owner_slot_reg;
  wire [   8:0] free_count = u_dut.free_count_reg;
  wire [   7:0] release_mask = u_dut.release_mask;
  wire [   3:0] release_count = u_dut.release_count;
  wire [   7:0] pick = u_dut.pick_reg;
  wire          pick_valid = u_dut.pick_valid_reg;

  function automatic [1:0] state_of;
    input [2047:0] states;
    input [6:0] rid;
    input [2:0] slot;
    begin
      state_of = states[{rid, slot, 1'b0}+:2];
    end
  endfunction

  function automatic owned_by;
    input [255:0] free;
    input [1791:0] rids;
    input [767:0] slots;
    input [7:0] entry;
    input [6:0] rid;
    input [2:0] slot;
    begin
      owned_by = !free[entry] && (rids[entry*7+:7] == rid) && (slots[entry*3+:3] == slot);
    end
  endfunction

  // ENVIRONMENT
  // Ingress commits only what the classification allows, and rfa_resp captures or cancels
  // only an in-flight slot with the pool entry that was reserved for it.
  wire [2:0] cap_slot = rs_cap_seq[2:0];
  wire [2:0] cancel_slot = rs_cancel_seq[2:0];
  wire cap_fire = rs_cap_valid && dd_cap_ready;

  always @(*) begin
    if (rst_n) begin
      assume (!dq_commit_new || (dq_valid && (dd_class == CLASS_NEW) && dd_pool_ok && !dq_ack_only));
      assume (!dq_commit_replay || (dq_valid && (dd_class == CLASS_REPLAY) && dd_rpl_room
                                    && !dq_ack_only && !dq_commit_new));
      assume (!rs_cap_valid || ((state_of(
          slot_state, rs_cap_rid, cap_slot
      ) == SLOT_IN_FLIGHT) && owned_by(
          pool_free, owner_rid, owner_slot, rs_cap_pool, rs_cap_rid, cap_slot
      )));
      assume (!rs_cancel_valid || ((state_of(
          slot_state, rs_cancel_rid, cancel_slot
      ) == SLOT_IN_FLIGHT) && owned_by(
          pool_free, owner_rid, owner_slot, rs_cancel_pool, rs_cancel_rid, cancel_slot
      )));
      assume (!(rs_cap_valid && rs_cancel_valid && (rs_cap_rid == rs_cancel_rid)
                && (cap_slot == cancel_slot)));
    end
  end

  // SYMBOLIC SEQUENCE SLOT AND POOL ENTRY
  // Registers without reset or initial value start anywhere and then hold, so the solver
  // chooses them.
  reg [6:0] sym_rid;
  reg [2:0] sym_slot;
  reg [7:0] sym_any_entry;
  always @(posedge clk) begin
    sym_rid       <= sym_rid;
    sym_slot      <= sym_slot;
    sym_any_entry <= sym_any_entry;
  end

  wire [1:0] sym_state = state_of(slot_state, sym_rid, sym_slot);
  wire sym_commit = dq_commit_new && (dq_rid == sym_rid) && (dq_seq[2:0] == sym_slot);
  wire sym_release = dq_valid && (dq_rid == sym_rid) && release_mask[sym_slot];
  wire sym_cancel = rs_cancel_valid && (rs_cancel_rid == sym_rid) && (cancel_slot == sym_slot);

  // The entry reserved at the commit is the one rfa_resp later names in a cancel.
  reg sym_live_reg;
  reg [7:0] sym_entry_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      sym_live_reg <= 1'b0;
    end else if (sym_commit) begin
      sym_live_reg  <= 1'b1;
      sym_entry_reg <= pick;
    end else if (sym_release || sym_cancel) begin
      sym_live_reg <= 1'b0;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!sym_cancel || (rs_cancel_pool == sym_entry_reg));
    end
  end

  wire entry_owned = owned_by(pool_free, owner_rid, owner_slot, sym_entry_reg, sym_rid, sym_slot);
  wire any_owned = owned_by(pool_free, owner_rid, owner_slot, sym_any_entry, sym_rid, sym_slot);

  // RESERVE RULE
  // The base is taken after this request's own ack has been applied.
  wire [7:0] seq_dist = dq_seq - base[dq_rid*8+:8] - {4'd0, release_count};
  wire non_base = (seq_dist != 8'd0);

  // PROPERTIES
  always @(*) begin
    if (started && rst_n) begin
      a_new_once : assert (!sym_commit || !sym_live_reg || sym_release);
      a_live_state : assert (sym_live_reg == (sym_state != SLOT_FREE));
      a_live_entry : assert (!sym_live_reg || entry_owned);
      a_entry_unique : assert (!any_owned || (sym_live_reg && (sym_any_entry == sym_entry_reg)));
      a_reserve :
      assert (!(dq_commit_new && non_base) || ({5'd0, release_count} + free_count > RESERVE));
      a_pick_free : assert (!pick_valid || pool_free[pick]);
      a_state_legal : assert (sym_state != 2'd3);
    end
  end

endmodule
