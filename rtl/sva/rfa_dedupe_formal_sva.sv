// Simulation twin of the rfa_dedupe proof: no sequence is admitted twice, every live slot
// owns exactly one pool entry, and a replay sends the row of its own sequence.
`include "rfa_widths.vh"
module rfa_dedupe_formal_sva #(
    parameter integer NUM_RID      = 128,
    parameter integer RID_W        = 7,
    parameter integer WINDOW       = 8,
    parameter integer SLOT_W       = 3,
    parameter integer NUM_POOL     = 256,
    parameter integer POOL_W       = 8,
    parameter integer FREE_W       = 9,
    parameter integer COUNT_W      = 4,
    parameter integer POOL_RESERVE = 64
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire [  NUM_RID*WINDOW*2-1:0] slot_state_reg,
    input wire [NUM_RID*`RFA_SEQ_W-1:0] base_reg,
    input wire [          NUM_POOL-1:0] pool_free_reg,
    input wire [          NUM_POOL-1:0] orphan_reg,
    input wire [    NUM_POOL*RID_W-1:0] owner_rid_reg,
    input wire [   NUM_POOL*SLOT_W-1:0] owner_slot_reg,
    input wire [            FREE_W-1:0] free_total,
    input wire [            POOL_W-1:0] dd_pool_idx,
    input wire                          offer_valid_reg,
    input wire                          dd_pool_ok,
    input wire [            WINDOW-1:0] release_mask,
    input wire [           COUNT_W-1:0] release_count,
    input wire                          dq_valid,
    input wire [             RID_W-1:0] dq_rid,
    input wire [        `RFA_SEQ_W-1:0] dq_seq,
    input wire                          dq_commit_new,
    input wire [             RID_W-1:0] dq_commit_rid,
    input wire [        `RFA_SEQ_W-1:0] dq_commit_seq,
    input wire [            POOL_W-1:0] dq_commit_pool,
    input wire                          rs_cancel_valid,
    input wire [             RID_W-1:0] rs_cancel_rid,
    input wire [            SLOT_W-1:0] rs_cancel_slot,
    input wire [            POOL_W-1:0] rs_cancel_pool,
    input wire                          cap_fire,
    input wire [  `RFA_POOL_DATA_W-1:0] cap_word,
    input wire                          r2_valid_reg,
    input wire [            POOL_W-1:0] rs_cap_pool,
    input wire [            POOL_W-1:0] replay_row,
    input wire [            POOL_W-1:0] read_entry,
    input wire                          replay_read,
    input wire [  RID_W+`RFA_SEQ_W-1:0] replay_head,
    input wire [  `RFA_POOL_DATA_W-1:0] chosen,
    input wire                          double0,
    input wire                          double1
);

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam integer PAIR_W = RID_W + SLOT_W;
  localparam integer NUM_PAIR = NUM_RID * WINDOW;
  localparam integer SEQ_W = `RFA_SEQ_W;

  // SHADOW OF EVERY (RID, SLOT)
  // The proof follows one symbolic pair. Here every pair has its own live bit and the entry
  // reserved for it, taken from the commits, acks and cancels alone.
  reg [NUM_PAIR-1:0] live_reg;
  reg [POOL_W-1:0] entry_reg[0:NUM_PAIR-1];
  reg [SEQ_W-1:0] seq_reg[0:NUM_PAIR-1];
  reg [`RFA_POOL_DATA_W-1:0] row_word_reg[0:NUM_POOL-1];  // by pool entry
  reg [RID_W+SEQ_W-1:0] row_owner_reg[0:NUM_POOL-1];  // (rid, seq) of the last commit
  reg [PAIR_W-1:0] walk_pair_reg;
  reg [POOL_W-1:0] walk_entry_reg;

  wire [PAIR_W-1:0] commit_pair = {dq_commit_rid, dq_commit_seq[SLOT_W-1:0]};
  wire [PAIR_W-1:0] cancel_pair = {rs_cancel_rid, rs_cancel_slot};
  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg       <= '0;
      walk_pair_reg  <= '0;
      walk_entry_reg <= '0;
    end else begin
      walk_pair_reg  <= (int'(walk_pair_reg) == NUM_PAIR - 1) ? '0 : walk_pair_reg + 1'b1;
      walk_entry_reg <= (int'(walk_entry_reg) == NUM_POOL - 1) ? '0 : walk_entry_reg + 1'b1;
      if (dq_valid) begin
        for (s = 0; s < WINDOW; s = s + 1) begin
          if (release_mask[s]) live_reg[{dq_rid, s[SLOT_W-1:0]}] <= 1'b0;
        end
      end
      if (rs_cancel_valid) live_reg[cancel_pair] <= 1'b0;
      if (cap_fire) row_word_reg[rs_cap_pool] <= cap_word;
      if (dq_commit_new) begin
        live_reg[commit_pair]         <= 1'b1;
        entry_reg[commit_pair]        <= dq_commit_pool;
        seq_reg[commit_pair]          <= dq_commit_seq;
        row_owner_reg[dq_commit_pool] <= {dq_commit_rid, dq_commit_seq};
      end
    end
  end

  // CHECKED PAIR AND ENTRY
  // One pair and one pool entry are checked each cycle, walking over all of them.
  wire [1:0] walk_state = slot_state_reg[{walk_pair_reg, 1'b0}+:2];
  wire [POOL_W-1:0] walk_pair_entry = entry_reg[walk_pair_reg];
  wire walk_pair_owned = !pool_free_reg[walk_pair_entry]
      && (owner_rid_reg[walk_pair_entry*RID_W+:RID_W] == walk_pair_reg[PAIR_W-1:SLOT_W])
      && (owner_slot_reg[walk_pair_entry*SLOT_W+:SLOT_W] == walk_pair_reg[SLOT_W-1:0]);
  wire [PAIR_W-1:0] walk_owner = {
    owner_rid_reg[walk_entry_reg*RID_W+:RID_W], owner_slot_reg[walk_entry_reg*SLOT_W+:SLOT_W]
  };

  wire commit_released = dq_valid && (dq_rid == dq_commit_rid)
      && release_mask[dq_commit_seq[SLOT_W-1:0]];
  wire [SEQ_W-1:0] seq_dist = dq_seq - base_reg[dq_rid*SEQ_W+:SEQ_W] - SEQ_W'(release_count);
  wire [FREE_W:0] room = (FREE_W + 1)'(free_total) + (FREE_W + 1)'(release_count)
      - (FREE_W + 1)'(dq_commit_new);  // for a flit in I1, with its own ack applied

  // A live pair holds the one sequence of its slot inside the window, so the check per
  // pair is the check per (rid, seq).
  wire [SEQ_W-1:0] walk_base = base_reg[walk_pair_reg[PAIR_W-1:SLOT_W]*SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] walk_seq_dist = seq_reg[walk_pair_reg] - walk_base;

  // PROPERTIES
  a_new_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_commit_new |-> !live_reg[commit_pair] || commit_released);

  a_live_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_reg[walk_pair_reg] |-> int'(walk_seq_dist) < WINDOW);

  // A replay leaves the pool at R2 with the row it read. It is checked on the decoded word,
  // so a row that the pool copies correct still passes.
  a_replay_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      r2_valid_reg && !(double0 && double1) |-> chosen == row_word_reg[replay_row]);

  // The row a replay reads was last committed for the replayed (rid, seq), also when the
  // ack has released it and a later sequence has taken its slot.
  a_replay_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_read |-> row_owner_reg[read_entry] == replay_head);

  a_live_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_reg[walk_pair_reg] == (walk_state != SLOT_FREE));

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) walk_state != 2'd3);

  a_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n) live_reg[walk_pair_reg] |-> walk_pair_owned);

  a_entry_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pool_free_reg[walk_entry_reg] && !orphan_reg[walk_entry_reg]
      |-> live_reg[walk_owner] && (entry_reg[walk_owner] == walk_entry_reg));

  // The proof assumes this of rfa_resp, so the simulation checks it.
  a_cancel_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_cancel_valid |-> live_reg[cancel_pair] && (rs_cancel_pool == entry_reg[cancel_pair]));

  // The room answered for a sequence other than the base keeps the reserve.
  a_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_valid && (seq_dist != '0) |=> !dd_pool_ok || $past(
      int'(room) > POOL_RESERVE
  ));

  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid_reg |-> pool_free_reg[dd_pool_idx]);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_total) == $countones(
      pool_free_reg
  ));

  a_pool_total :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_total) + $countones(
      live_reg
  ) + $countones(
      orphan_reg
  ) == NUM_POOL);

endmodule

bind rfa_dedupe rfa_dedupe_formal_sva #(
    .NUM_RID     (NUM_RID),
    .RID_W       (RID_W),
    .WINDOW      (WINDOW),
    .SLOT_W      (SLOT_W),
    .NUM_POOL    (NUM_POOL),
    .POOL_W      (POOL_W),
    .FREE_W      (FREE_W),
    .COUNT_W     (COUNT_W),
    .POOL_RESERVE(POOL_RESERVE)
) u_rfa_dedupe_formal_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_state_reg (slot_state_reg),
    .base_reg       (base_reg),
    .pool_free_reg  (pool_free_reg),
    .orphan_reg     (orphan_reg),
    .owner_rid_reg  (owner_rid_reg),
    .owner_slot_reg (owner_slot_reg),
    .free_total     (free_total),
    .dd_pool_idx    (dd_pool_idx),
    .offer_valid_reg(offer_valid_reg),
    .dd_pool_ok     (dd_pool_ok),
    .release_mask   (release_mask),
    .release_count  (release_count),
    .dq_valid       (dq_valid),
    .dq_rid         (dq_rid),
    .dq_seq         (dq_seq),
    .dq_commit_new  (dq_commit_new),
    .dq_commit_rid  (dq_commit_rid),
    .dq_commit_seq  (dq_commit_seq),
    .dq_commit_pool (dq_commit_pool),
    .rs_cancel_valid(rs_cancel_valid),
    .rs_cancel_rid  (rs_cancel_rid),
    .rs_cancel_slot (cancel_slot),
    .rs_cancel_pool (rs_cancel_pool),
    .cap_fire       (cap_fire),
    .cap_word       (cap_word),
    .r2_valid_reg   (u_replay.r2_valid_reg),
    .rs_cap_pool    (rs_cap_pool),
    .replay_row     (u_replay.r2_row_reg),
    .read_entry     (read_entry),
    .replay_read    (replay_read),
    .replay_head    (u_replay.replay_head),
    .chosen         (u_replay.chosen),
    .double0        (u_replay.double0),
    .double1        (u_replay.double1)
);
