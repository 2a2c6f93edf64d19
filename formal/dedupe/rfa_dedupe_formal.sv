// Formal wrapper for rfa_dedupe: one execution per sequence, and replays return the capture.
`include "rfa_widths.vh"
module rfa_dedupe_formal #(
    parameter integer NUM_RID      = 2,
    parameter integer RID_W        = 1,
    parameter integer WINDOW       = 4,
    parameter integer SLOT_W       = 2,
    parameter integer NUM_POOL     = 4,
    parameter integer POOL_W       = 2,
    parameter integer POOL_RESERVE = 2
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     dq_valid,
    input wire [        RID_W-1:0] dq_rid,
    input wire [   `RFA_SEQ_W-1:0] dq_seq,
    input wire [   `RFA_SEQ_W-1:0] dq_ack,
    input wire                     dq_ack_only,
    input wire                     take_new,         // ingress admits a NEW request it may admit
    input wire                     take_replay,      // ingress queues a REPLAY with room for it
    input wire                     rs_cap_valid,
    input wire [        RID_W-1:0] rs_cap_rid,
    input wire [   `RFA_SEQ_W-1:0] rs_cap_seq,
    input wire [       POOL_W-1:0] rs_cap_pool,
    input wire [`RFA_STATUS_W-1:0] rs_cap_status,
    input wire [ `RFA_VALUE_W-1:0] rs_cap_value,
    input wire                     rs_cancel_valid,
    input wire [        RID_W-1:0] rs_cancel_rid,
    input wire [   `RFA_SEQ_W-1:0] rs_cancel_seq,
    input wire [       POOL_W-1:0] rs_cancel_pool,
    input wire                     rs_rpl_ready
);

  `include "rfa_defs.vh"

  localparam integer SEQ_W = RFA_SEQ_W;
  localparam integer STATE_W = 2;
  localparam integer SLOTS_W = WINDOW * STATE_W;
  localparam integer FREE_W = $clog2(NUM_POOL + 1);
  localparam integer COUNT_W = $clog2(WINDOW + 1);
  localparam integer CLASS_W = 2;
  localparam integer POOL_WORD_W = RFA_POOL_DATA_W + RFA_POOL_CHECK_W;
  localparam integer REQ_W = RID_W + SEQ_W;
  localparam [CLASS_W-1:0] CLASS_NEW = 0;
  localparam [CLASS_W-1:0] CLASS_REPLAY = 2;
  localparam [STATE_W-1:0] SLOT_FREE = 0;
  localparam [STATE_W-1:0] SLOT_IN_FLIGHT = 1;
  localparam [STATE_W-1:0] SLOT_DONE = 2;
  localparam [SEQ_W-1:0] WINDOW_SEQ = WINDOW;

  wire [         CLASS_W-1:0] dd_class;
  wire                        dd_pool_ok;
  wire                        dd_pool_ok_taken;
  wire [          POOL_W-1:0] dd_pool_idx;
  wire                        dd_ack_err;
  wire [                 3:0] dd_rpl_free;
  wire                        dd_cap_ready;
  wire                        dd_rpl_valid;
  wire [           RID_W-1:0] dd_rpl_rid;
  wire [           SEQ_W-1:0] dd_rpl_seq;
  wire [    RFA_STATUS_W-1:0] dd_rpl_status;
  wire [     RFA_VALUE_W-1:0] dd_rpl_value;
  wire [                 1:0] dd_ce;
  wire [                 1:0] dd_ue;
  wire [RFA_POOL_CHECK_W-1:0] dd_syndrome0;
  wire [RFA_POOL_CHECK_W-1:0] dd_syndrome1;
  wire [          POOL_W-1:0] dd_err_row;

  // I2 and I3 registers of rfa_ingress
  reg                         i2_valid_reg;
  reg  [           RID_W-1:0] i2_rid_reg;
  reg  [           SEQ_W-1:0] i2_seq_reg;
  reg                         dq_commit_new;
  reg                         dq_commit_replay;
  reg  [           RID_W-1:0] dq_commit_rid;
  reg  [           SEQ_W-1:0] dq_commit_seq;
  reg  [          POOL_W-1:0] dq_commit_pool;

  rfa_dedupe #(
      .NUM_RID     (NUM_RID),
      .WINDOW      (WINDOW),
      .NUM_POOL    (NUM_POOL),
      .POOL_RESERVE(POOL_RESERVE)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .dq_valid        (dq_valid),
      .dq_rid          (dq_rid),
      .dq_seq          (dq_seq),
      .dq_ack          (dq_ack),
      .dd_class        (dd_class),
      .dd_pool_ok      (dd_pool_ok),
      .dd_pool_ok_taken(dd_pool_ok_taken),
      .dd_pool_idx     (dd_pool_idx),
      .dd_ack_err      (dd_ack_err),
      .dd_rpl_free     (dd_rpl_free),
      .dq_commit_new   (dq_commit_new),
      .dq_commit_replay(dq_commit_replay),
      .dq_commit_rid   (dq_commit_rid),
      .dq_commit_seq   (dq_commit_seq),
      .dq_commit_pool  (dq_commit_pool),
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
  reg started_reg;  // one cycle out of reset, so the registered answers are defined
  always @(posedge clk) started_reg <= rst_n;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // DUT STATE
  wire [NUM_RID*SLOTS_W-1:0] slot_state = u_dut.slot_state_reg;
  wire [  NUM_RID*SEQ_W-1:0] base = u_dut.base_reg;
  wire [       NUM_POOL-1:0] pool_free = u_dut.pool_free_reg;
  wire [ NUM_POOL*RID_W-1:0] owner_rid = u_dut.owner_rid_reg;
  wire [NUM_POOL*SLOT_W-1:0] owner_slot = u_dut.owner_slot_reg;
  wire [         FREE_W-1:0] free_count = u_dut.free_total;
  wire [         WINDOW-1:0] release_mask = u_dut.release_mask;
  wire [        COUNT_W-1:0] release_count = u_dut.release_count;
  wire [         POOL_W-1:0] offer = u_dut.dd_pool_idx;
  wire [       NUM_POOL-1:0] orphan = u_dut.orphan_reg;
  wire [       NUM_POOL-1:0] taken = pool_free | orphan;  // not owned by a live slot
  wire                       offer_valid = u_dut.offer_valid_reg;

  function automatic [STATE_W-1:0] state_of;
    input [NUM_RID*SLOTS_W-1:0] states;
    input [RID_W-1:0] rid;
    input [SLOT_W-1:0] slot;
    begin
      state_of = states[rid*SLOTS_W+slot*STATE_W+:STATE_W];
    end
  endfunction

  function automatic owned_by;
    input [NUM_POOL-1:0] free;
    input [NUM_POOL*RID_W-1:0] rids;
    input [NUM_POOL*SLOT_W-1:0] slots;
    input [POOL_W-1:0] entry;
    input [RID_W-1:0] rid;
    input [SLOT_W-1:0] slot;
    begin
      owned_by = !free[entry] && (rids[entry*RID_W+:RID_W] == rid)
          && (slots[entry*SLOT_W+:SLOT_W] == slot);
    end
  endfunction

  // INGRESS
  // The I2 and I3 registers of rfa_ingress, with the admission left to the solver where the
  // tracker or a legality check could refuse it. A replay is queued only with room, which the
  // launch rule of rfa_ingress reserves.

  wire copy_ahead = dq_commit_new && (dq_commit_rid == i2_rid_reg) && (dq_commit_seq == i2_seq_reg);
  wire pool_room = dq_commit_new ? dd_pool_ok_taken : dd_pool_ok;
  wire admit = i2_valid_reg && (dd_class == CLASS_NEW) && !copy_ahead && pool_room && take_new;
  wire replay = i2_valid_reg && (dd_class == CLASS_REPLAY) && take_replay
      && ({1'b0, dd_rpl_free} > {4'd0, dq_commit_replay});

  always @(posedge clk) begin
    if (!rst_n) begin
      i2_valid_reg     <= 1'b0;
      dq_commit_new    <= 1'b0;
      dq_commit_replay <= 1'b0;
    end else begin
      i2_valid_reg     <= dq_valid && !dq_ack_only;
      dq_commit_new    <= admit;
      dq_commit_replay <= replay;
    end
  end

  always @(posedge clk) begin
    i2_rid_reg     <= dq_rid;
    i2_seq_reg     <= dq_seq;
    dq_commit_rid  <= i2_rid_reg;
    dq_commit_seq  <= i2_seq_reg;
    dq_commit_pool <= dd_pool_idx;
  end

  // ENVIRONMENT
  // rfa_resp captures or cancels only an in-flight slot with the pool entry that was
  // reserved for it.
  wire [SLOT_W-1:0] cap_slot = rs_cap_seq[SLOT_W-1:0];
  wire [SLOT_W-1:0] cancel_slot = rs_cancel_seq[SLOT_W-1:0];
  wire cap_fire = rs_cap_valid && dd_cap_ready;

  always @(*) begin
    if (rst_n) begin
      assume (!rs_cap_valid || ((state_of(
          slot_state, rs_cap_rid, cap_slot
      ) == SLOT_IN_FLIGHT) && owned_by(
          taken, owner_rid, owner_slot, rs_cap_pool, rs_cap_rid, cap_slot
      )));
      assume (!rs_cancel_valid || ((state_of(
          slot_state, rs_cancel_rid, cancel_slot
      ) == SLOT_IN_FLIGHT) && owned_by(
          taken, owner_rid, owner_slot, rs_cancel_pool, rs_cancel_rid, cancel_slot
      )));
      assume (!(rs_cap_valid && rs_cancel_valid && (rs_cap_rid == rs_cancel_rid)
                && (cap_slot == cancel_slot)));
    end
  end

  // FOLLOWED SEQUENCE AND POOL ENTRY
  // Registers without reset or initial value start anywhere and then hold, so the solver
  // chooses them.
  reg [RID_W-1:0] sym_rid;
  reg [SEQ_W-1:0] sym_seq;
  always @(posedge clk) begin
    sym_rid <= sym_rid;
    sym_seq <= sym_seq;
  end

  wire [SLOT_W-1:0] sym_slot = sym_seq[SLOT_W-1:0];
  wire [STATE_W-1:0] sym_state = state_of(slot_state, sym_rid, sym_slot);
  wire [SEQ_W-1:0] sym_dist = sym_seq - base[sym_rid*SEQ_W+:SEQ_W];
  wire sym_in_window = (sym_dist < WINDOW_SEQ);
  wire sym_commit = dq_commit_new && (dq_commit_rid == sym_rid) && (dq_commit_seq == sym_seq);
  wire sym_release = dq_valid && (dq_rid == sym_rid) && release_mask[sym_slot];
  wire sym_cancel = rs_cancel_valid && (rs_cancel_rid == sym_rid) && (cancel_slot == sym_slot);
  wire sym_capture = cap_fire && (rs_cap_rid == sym_rid) && (cap_slot == sym_slot);

  // EXECUTIONS OF THE FOLLOWED SEQUENCE
  // An execution starts with its NEW commit and ends when the cumulative ack releases it or
  // rfa_resp cancels it. The row written at its capture is kept for the replay check.
  reg sym_live_reg;
  reg sym_captured_reg;
  reg [POOL_W-1:0] sym_entry_reg;
  reg [POOL_WORD_W-1:0] sym_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sym_live_reg     <= 1'b0;
      sym_captured_reg <= 1'b0;
    end else if (sym_commit) begin
      sym_live_reg     <= 1'b1;
      sym_captured_reg <= 1'b0;
      sym_entry_reg    <= dq_commit_pool;
    end else if (sym_release || sym_cancel) begin
      sym_live_reg     <= 1'b0;
      sym_captured_reg <= 1'b0;
    end else if (sym_live_reg && sym_capture) begin
      sym_captured_reg <= 1'b1;
      sym_row_reg      <= u_dut.pool_wdata;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!sym_cancel || (rs_cancel_pool == sym_entry_reg));
    end
  end

  wire entry_owned = owned_by(taken, owner_rid, owner_slot, sym_entry_reg, sym_rid, sym_slot);

  // At this size every pool entry is checked, so ownership needs no followed entry.
  reg only_entry;
  reg count_match;
  integer e;
  always @(*) begin
    only_entry = 1'b1;
    for (e = 0; e < NUM_POOL; e = e + 1) begin
      if (sym_in_window && owned_by(
              taken, owner_rid, owner_slot, e[POOL_W-1:0], sym_rid, sym_slot
          ) && !(sym_live_reg && (e[POOL_W-1:0] == sym_entry_reg))) begin
        only_entry = 1'b0;
      end
    end
    count_match = ({{(32 - FREE_W) {1'b0}}, free_count} == $countones(pool_free));
  end

  // Every entry in use belongs to a live slot, every live slot owns exactly one entry, and
  // no slot holds the unused state.
  reg owners_live;
  reg slots_owned;
  integer pe;
  integer pr;
  integer ps;
  integer owned;
  always @(*) begin
    owners_live = 1'b1;
    slots_owned = 1'b1;
    for (pe = 0; pe < NUM_POOL; pe = pe + 1) begin
      if (!taken[pe] && (state_of(
              slot_state, owner_rid[pe*RID_W+:RID_W], owner_slot[pe*SLOT_W+:SLOT_W]
          ) == SLOT_FREE)) begin
        owners_live = 1'b0;
      end
    end
    for (pr = 0; pr < NUM_RID; pr = pr + 1) begin
      for (ps = 0; ps < WINDOW; ps = ps + 1) begin
        owned = 0;
        for (pe = 0; pe < NUM_POOL; pe = pe + 1) begin
          if (owned_by(
                  taken, owner_rid, owner_slot, pe[POOL_W-1:0], pr[RID_W-1:0], ps[SLOT_W-1:0]
              )) begin
            owned = owned + 1;
          end
        end
        if ((state_of(
                slot_state, pr[RID_W-1:0], ps[SLOT_W-1:0]
            ) == SLOT_FREE) ? (owned != 0) : (owned != 1)) begin
          slots_owned = 1'b0;
        end
        if (state_of(slot_state, pr[RID_W-1:0], ps[SLOT_W-1:0]) == 2'd3) begin
          slots_owned = 1'b0;
        end
      end
    end
  end

  // FOLLOWED POOL ENTRY
  // A replay is followed by the entry it holds. The entry keeps the (rid, seq) of its last
  // commit and the row of its capture, and every replay that holds it must name that
  // (rid, seq) and read that row, also after the ack has released the sequence.
  localparam integer DEPTH = `RFA_REPLAY_DEPTH;
  localparam integer HOLD_W = $clog2(DEPTH + 4);
  localparam integer PTR_W = $clog2(DEPTH);

  reg [POOL_W-1:0] sym_pool;
  always @(posedge clk) sym_pool <= sym_pool;

  reg [REQ_W-1:0] pool_owner_reg;
  reg pool_captured_reg;
  reg [POOL_WORD_W-1:0] pool_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pool_captured_reg <= 1'b0;
    end else if (dq_commit_new && (dq_commit_pool == sym_pool)) begin
      pool_owner_reg    <= {dq_commit_rid, dq_commit_seq};
      pool_captured_reg <= 1'b0;
    end else if (cap_fire && (rs_cap_pool == sym_pool)) begin
      pool_captured_reg <= 1'b1;
      pool_row_reg      <= u_dut.pool_wdata;
    end
  end

  wire [RID_W-1:0] pool_rid = pool_owner_reg[REQ_W-1:SEQ_W];
  wire [SEQ_W-1:0] pool_seq = pool_owner_reg[SEQ_W-1:0];
  wire [SLOT_W-1:0] pool_slot = pool_seq[SLOT_W-1:0];
  wire pool_live = !taken[sym_pool];
  wire pool_orphan = orphan[sym_pool];
  wire [STATE_W-1:0] pool_state = state_of(slot_state, pool_rid, pool_slot);
  wire [SEQ_W-1:0] pool_dist = pool_seq - base[pool_rid*SEQ_W+:SEQ_W];
  wire [HOLD_W-1:0] pool_holds = u_dut.hold_count_reg[sym_pool*HOLD_W+:HOLD_W];
  wire [POOL_WORD_W-1:0] ram0_entry = u_dut.u_pool_ram0.mem[sym_entry_reg];
  wire [POOL_WORD_W-1:0] ram1_entry = u_dut.u_pool_ram1.mem[sym_entry_reg];
  wire [POOL_WORD_W-1:0] ram0_pool = u_dut.u_pool_ram0.mem[sym_pool];
  wire [POOL_WORD_W-1:0] ram1_pool = u_dut.u_pool_ram1.mem[sym_pool];

  // Replays on their way that hold the followed entry: I2, I3 and the request queue.
  wire i2_ref = u_dut.i2_hold_reg && (u_dut.i2_entry_reg == sym_pool);
  wire i3_ref = u_dut.i3_hold_reg && (u_dut.i3_entry_reg == sym_pool);
  wire [REQ_W-1:0] i2_req = {i2_rid_reg, i2_seq_reg};
  wire [REQ_W-1:0] i3_req = {dq_commit_rid, dq_commit_seq};
  wire [PTR_W-1:0] queue_rd = u_dut.u_replay.u_replay_fifo.rd_ptr_reg;
  wire [PTR_W:0] queue_count = u_dut.u_replay.u_replay_fifo.count_reg;

  reg queue_refs_ok;
  integer queue_refs;
  integer q;
  reg [PTR_W-1:0] queue_pos;
  reg [REQ_W+POOL_W-1:0] queue_item;
  always @(*) begin
    queue_refs_ok = 1'b1;
    queue_refs = 0;
    for (q = 0; q < DEPTH; q = q + 1) begin
      queue_pos  = queue_rd + q[PTR_W-1:0];
      queue_item = u_dut.u_replay.u_replay_fifo.entry[queue_pos];
      if ((q < queue_count) && (queue_item[POOL_W-1:0] == sym_pool)) begin
        queue_refs = queue_refs + 1;
        if (queue_item[REQ_W+POOL_W-1:POOL_W] != pool_owner_reg) queue_refs_ok = 1'b0;
      end
    end
  end

  wire [31:0] pool_refs = queue_refs + {31'd0, i2_ref} + {31'd0, i3_ref};

  // The same count for every entry, as the free count depends on all of them.
  reg holds_ok;
  integer he;
  integer hq;
  integer refs;
  reg [PTR_W-1:0] hold_pos;
  reg [REQ_W+POOL_W-1:0] hold_item;
  always @(*) begin
    holds_ok = 1'b1;
    for (he = 0; he < NUM_POOL; he = he + 1) begin
      refs = 0;
      if (u_dut.i2_hold_reg && (u_dut.i2_entry_reg == he[POOL_W-1:0])) refs = refs + 1;
      if (u_dut.i3_hold_reg && (u_dut.i3_entry_reg == he[POOL_W-1:0])) refs = refs + 1;
      for (hq = 0; hq < DEPTH; hq = hq + 1) begin
        hold_pos  = queue_rd + hq[PTR_W-1:0];
        hold_item = u_dut.u_replay.u_replay_fifo.entry[hold_pos];
        if ((hq < queue_count) && (hold_item[POOL_W-1:0] == he[POOL_W-1:0])) refs = refs + 1;
      end
      if ({{(32 - HOLD_W) {1'b0}}, u_dut.hold_count_reg[he*HOLD_W+:HOLD_W]} != refs) begin
        holds_ok = 1'b0;
      end
      if ((refs != 0) && pool_free[he]) holds_ok = 1'b0;
      if (orphan[he] && ((refs == 0) || pool_free[he])) holds_ok = 1'b0;
      if ((refs != 0) && !taken[he] && (state_of(
              slot_state, owner_rid[he*RID_W+:RID_W], owner_slot[he*SLOT_W+:SLOT_W]
          ) != SLOT_DONE)) begin
        holds_ok = 1'b0;
      end
    end
  end

  wire replay_read = u_dut.replay_read;
  wire read_pool = replay_read && (u_dut.read_entry == sym_pool);
  wire r1_pool = u_dut.u_replay.r1_valid_reg && (u_dut.u_replay.r1_row_reg == sym_pool);
  wire r2_pool = u_dut.u_replay.r2_valid_reg && (u_dut.u_replay.r2_row_reg == sym_pool);

  reg [POOL_WORD_W-1:0] expect1_row_reg;
  reg [POOL_WORD_W-1:0] expect2_row_reg;
  reg [REQ_W-1:0] expect1_req_reg;
  reg [REQ_W-1:0] expect2_req_reg;
  always @(posedge clk) begin
    expect1_row_reg <= pool_row_reg;
    expect2_row_reg <= expect1_row_reg;
    expect1_req_reg <= pool_owner_reg;
    expect2_req_reg <= expect1_req_reg;
  end

  // RESERVE RULE
  // The base is taken after this request's own ack has been applied, and the room counts the
  // entries that ack frees less the entry committed in the same cycle.
  wire [SEQ_W-1:0] seq_dist = dq_seq - base[dq_rid*SEQ_W+:SEQ_W] - {{(SEQ_W - COUNT_W) {1'b0}}, release_count};
  wire non_base = (seq_dist != {SEQ_W{1'b0}});
  wire [FREE_W:0] room = {1'b0, free_count} + {{(FREE_W + 1 - COUNT_W) {1'b0}}, release_count}
      - {{FREE_W{1'b0}}, dq_commit_new};
  reg reserve_kept_reg;
  always @(posedge clk) begin
    reserve_kept_reg <= !dq_valid || !non_base || (room > POOL_RESERVE);
  end

  // The followed sequence in I2 is not live when dedupe called it NEW and I3 does not hold it.
  wire i2_sym = i2_valid_reg && (i2_rid_reg == sym_rid) && (i2_seq_reg == sym_seq);
  wire i3_sym = dq_commit_new && (dq_commit_rid == sym_rid) && (dq_commit_seq == sym_seq);

  // A request dedupe called NEW keeps a FREE slot inside its window until its commit.
  wire i2_new = i2_valid_reg && (dd_class == CLASS_NEW) && !copy_ahead;
  wire [SEQ_W-1:0] i2_dist = i2_seq_reg - base[i2_rid_reg*SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] i3_dist = dq_commit_seq - base[dq_commit_rid*SEQ_W+:SEQ_W];
  wire i2_free = (state_of(
      slot_state, i2_rid_reg, i2_seq_reg[SLOT_W-1:0]
  ) == SLOT_FREE) && (i2_dist < WINDOW_SEQ);
  wire i3_free = (state_of(
      slot_state, dq_commit_rid, dq_commit_seq[SLOT_W-1:0]
  ) == SLOT_FREE) && (i3_dist < WINDOW_SEQ);

  // PROPERTIES
  always @(*) begin
    if (started && rst_n) begin
      // at most one execution
      a_new_once : assert (!sym_commit || !sym_live_reg);

      // a replay sends the capture of its own (rid, seq)
      a_replay_data :
      assert (!r2_pool || ((u_dut.u_pool_ram0.rdata_reg == expect2_row_reg)
                           && (u_dut.u_pool_ram1.rdata_reg == expect2_row_reg)
                           && (u_dut.u_replay.r2_req_reg == expect2_req_reg)));
      a_replay_owner : assert (!read_pool || (u_dut.u_replay.replay_head == pool_owner_reg));

      // strengthening
      a_live_state : assert (sym_live_reg == (sym_in_window && (sym_state != SLOT_FREE)));
      a_captured_state : assert (sym_captured_reg == (sym_live_reg && (sym_state == SLOT_DONE)));
      a_state_legal : assert (sym_state != 2'd3);
      a_live_entry : assert (!sym_live_reg || entry_owned);
      a_entry_unique : assert (only_entry);
      a_captured_row :
      assert (!sym_captured_reg || ((ram0_entry == sym_row_reg) && (ram1_entry == sym_row_reg)));
      a_read_pipe : assert (!u_dut.u_replay.r1_valid_reg || u_dut.u_pool_ram0.array_rvalid_reg);
      a_read_pipe1 : assert (!u_dut.u_replay.r1_valid_reg || u_dut.u_pool_ram1.array_rvalid_reg);
      a_read_stage1 :
      assert (!r1_pool || ((u_dut.u_pool_ram0.array_rdata_reg == expect1_row_reg)
                           && (u_dut.u_pool_ram1.array_rdata_reg == expect1_row_reg)
                           && (u_dut.u_replay.r1_req_reg == expect1_req_reg)));
      a_pool_live :
      assert (!pool_live || ((owner_rid[sym_pool*RID_W+:RID_W] == pool_rid)
                             && (owner_slot[sym_pool*SLOT_W+:SLOT_W] == pool_slot)
                             && (pool_state != SLOT_FREE) && (pool_dist < WINDOW_SEQ)
                             && (pool_captured_reg == (pool_state == SLOT_DONE))));
      a_pool_orphan :
      assert (!pool_orphan || (!pool_free[sym_pool] && pool_captured_reg
                               && (owner_rid[sym_pool*RID_W+:RID_W] == pool_rid)
                               && (owner_slot[sym_pool*SLOT_W+:SLOT_W] == pool_slot)));
      a_pool_row :
      assert (!(!pool_free[sym_pool] && pool_captured_reg)
              || ((ram0_pool == pool_row_reg) && (ram1_pool == pool_row_reg)));
      a_hold_refs : assert ({{(32 - HOLD_W) {1'b0}}, pool_holds} == pool_refs);
      a_hold_owned : assert ((pool_holds == '0) || (!pool_free[sym_pool] && pool_captured_reg));
      a_orphan_held : assert (!pool_orphan || (pool_holds != '0));
      a_queue_refs : assert (queue_refs_ok);
      a_i2_ref : assert (!i2_ref || (i2_req == pool_owner_reg));
      a_i3_ref : assert (!i3_ref || (i3_req == pool_owner_reg));
      a_queue_count : assert ({1'b0, queue_count} <= DEPTH);
      a_queue_room : assert ({28'd0, dd_rpl_free} + {27'd0, queue_count} == DEPTH);
      a_holds : assert (holds_ok);
      a_queue_ptrs : assert (u_dut.u_replay.u_replay_fifo.wr_ptr_reg == queue_rd + queue_count[PTR_W-1:0]);
      a_i2_hold : assert (!(i2_valid_reg && (dd_class == CLASS_REPLAY)) || u_dut.i2_hold_reg);
      a_i3_hold : assert (!dq_commit_replay || u_dut.i3_hold_reg);
      a_reserve : assert (!started_reg || !dd_pool_ok || reserve_kept_reg);
      a_offer_free : assert (!offer_valid || pool_free[offer]);
      a_commit_free : assert (!dq_commit_new || pool_free[dq_commit_pool]);
      a_count_match : assert (count_match);
      a_i2_free : assert (!i2_new || i2_free);
      a_i3_free : assert (!dq_commit_new || i3_free);
      a_owners_live : assert (owners_live);
      a_slots_owned : assert (slots_owned);
      a_room_offer : assert (!dd_pool_ok || offer_valid);
      a_taken_alone : assert (!dd_pool_ok_taken || dd_pool_ok);
      a_taken_offer : assert (!(dd_pool_ok_taken && dq_commit_new) || (offer != dq_commit_pool));
      a_i2_new : assert (!(i2_sym && (dd_class == CLASS_NEW) && !i3_sym) || !sym_live_reg);
    end
  end

endmodule
