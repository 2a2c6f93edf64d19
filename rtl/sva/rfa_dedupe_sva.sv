// Assertions for rfa_dedupe.
`include "rfa_widths.vh"
module rfa_dedupe_sva #(
    parameter integer NUM_RID      = 128,
    parameter integer RID_W        = 7,
    parameter integer WINDOW       = 8,
    parameter integer SLOT_W       = 3,
    parameter integer NUM_POOL     = 256,
    parameter integer POOL_W       = 8,
    parameter integer FREE_W       = 9,
    parameter integer COUNT_W      = 4,
    parameter integer POOL_RESERVE = 64,
    parameter integer REPLAY_DEPTH = 8,
    parameter integer RPL_FREE_W   = 4,
    parameter integer HOLD_W       = 4
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire [  NUM_RID*WINDOW*2-1:0] slot_state_reg,
    input wire [NUM_RID*`RFA_SEQ_W-1:0] base_reg,
    input wire [          NUM_POOL-1:0] pool_free_reg,
    input wire [            FREE_W-1:0] free_total,        // free entries, late frees included
    input wire [           COUNT_W-1:0] release_taken,
    input wire [   NUM_POOL*HOLD_W-1:0] hold_count_reg,
    input wire [          NUM_POOL-1:0] orphan_reg,
    input wire [    NUM_POOL*RID_W-1:0] owner_rid_reg,
    input wire [   NUM_POOL*SLOT_W-1:0] owner_slot_reg,
    input wire                          i3_hold_reg,
    input wire [            POOL_W-1:0] i3_entry_reg,
    input wire [            POOL_W-1:0] read_entry,
    input wire                          seq_is_base,
    input wire                          dq_valid,
    input wire [             RID_W-1:0] dq_rid,
    input wire [        `RFA_SEQ_W-1:0] dq_seq,
    input wire                          dq_commit_new,
    input wire                          dq_commit_replay,
    input wire [             RID_W-1:0] dq_commit_rid,
    input wire [        `RFA_SEQ_W-1:0] dq_commit_seq,
    input wire [            POOL_W-1:0] dq_commit_pool,
    input wire                          dd_pool_ok,
    input wire                          dd_pool_ok_taken,
    input wire [            POOL_W-1:0] dd_pool_idx,
    input wire                          offer_valid_reg,
    input wire                          offer_early,       // the offer is one R' cannot take
    input wire [        RPL_FREE_W-1:0] dd_rpl_free,
    input wire                          replay_full,
    input wire [        RPL_FREE_W-1:0] replay_count,
    input wire                          cap_fire,
    input wire                          replay_read,
    input wire [  RID_W+`RFA_SEQ_W-1:0] replay_head,
    input wire [             RID_W-1:0] rs_cap_rid,
    input wire [            SLOT_W-1:0] rs_cap_slot,
    input wire [            POOL_W-1:0] rs_cap_pool,
    input wire                          rs_cancel_valid,
    input wire [             RID_W-1:0] rs_cancel_rid,
    input wire [            SLOT_W-1:0] rs_cancel_slot,
    input wire [            POOL_W-1:0] rs_cancel_pool,
    input wire                          dd_rpl_valid,
    input wire                          rs_rpl_ready,
    input wire [             RID_W-1:0] dd_rpl_rid,
    input wire [        `RFA_SEQ_W-1:0] dd_rpl_seq,
    input wire [     `RFA_STATUS_W-1:0] dd_rpl_status
);

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_IN_FLIGHT = 2'd1;
  localparam integer SEQ_W = `RFA_SEQ_W;

  wire [1:0] cap_state = slot_state_reg[rs_cap_rid*WINDOW*2+rs_cap_slot*2+:2];
  wire [1:0] cancel_state = slot_state_reg[rs_cancel_rid*WINDOW*2+rs_cancel_slot*2+:2];
  wire [SLOT_W-1:0] commit_slot = dq_commit_seq[SLOT_W-1:0];
  wire [1:0] commit_state = slot_state_reg[dq_commit_rid*WINDOW*2+commit_slot*2+:2];
  wire [SEQ_W-1:0] commit_dist = dq_commit_seq - base_reg[dq_commit_rid*SEQ_W+:SEQ_W];

  // Pool room of the request in I1, counted from the registers as the specification counts it
  wire [FREE_W:0] room = (FREE_W + 1)'(free_total) + (FREE_W + 1)'(release_taken)
      - (FREE_W + 1)'(dq_commit_new);
  wire room_alone = seq_is_base ? (int'(room) >= 1) : (int'(room) > POOL_RESERVE);
  wire room_taken = seq_is_base ? (int'(room) >= 2) : (int'(room) > POOL_RESERVE + 1);

  // POOL ACCOUNTING
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_total == $countones(pool_free_reg));

  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid_reg |-> pool_free_reg[dd_pool_idx]);

  a_pool_flags_exact :
  assert property (@(posedge clk) disable iff (!rst_n) dq_valid |=> (dd_pool_ok == $past(
      room_alone
  )) && (dd_pool_ok_taken == $past(
      room_taken
  )));

  // An offer backs each flag: any offer for the request alone, and one that the request ahead
  // cannot take when it takes an entry.
  a_offer_backs_room :
  assert property (@(posedge clk) disable iff (!rst_n) dd_pool_ok |-> offer_valid_reg);

  a_offer_backs_taken_room :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 dd_pool_ok_taken |-> $past(offer_early));

  // COMMITS
  // Covers the copies one, two and three cycles behind and an ack past a pending commit.
  a_commit_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_commit_new |-> (commit_state == SLOT_FREE) && (int'(commit_dist) < WINDOW));

  a_commit_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) dq_commit_new |-> pool_free_reg[dq_commit_pool]);

  a_commit_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(dq_commit_new && dq_commit_replay));

  // CAPTURE AND CANCEL
  a_capture_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) cap_fire |-> cap_state == SLOT_IN_FLIGHT);

  a_capture_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cap_fire |-> !pool_free_reg[rs_cap_pool]);

  a_cancel_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_cancel_valid |-> cancel_state == SLOT_IN_FLIGHT && !pool_free_reg[rs_cancel_pool]);

  a_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(cap_fire && replay_read));

  // REPLAY QUEUE
  a_replay_room :
  assert property (@(posedge clk) disable iff (!rst_n) dq_commit_replay |-> !replay_full);

  // REPLAY HOLDS
  // The entry a replay reads is still held and owned by the replayed (rid, slot), so it was
  // never offered to a later sequence, however far the window has moved.
  wire [ RID_W-1:0] replay_rid = replay_head[RID_W+SEQ_W-1:SEQ_W];
  wire [SLOT_W-1:0] replay_slot = replay_head[SLOT_W-1:0];
  wire [HOLD_W-1:0] read_count = hold_count_reg[read_entry*HOLD_W+:HOLD_W];
  wire [SLOT_W-1:0] commit_slot_of_entry = owner_slot_reg[i3_entry_reg*SLOT_W+:SLOT_W];

  a_replay_entry_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_read |-> (read_count != '0) && !pool_free_reg[read_entry]
      && (owner_rid_reg[read_entry*RID_W+:RID_W] == replay_rid)
      && (owner_slot_reg[read_entry*SLOT_W+:SLOT_W] == replay_slot));

  a_replay_commit_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_commit_replay |-> i3_hold_reg && !pool_free_reg[i3_entry_reg]
      && (owner_rid_reg[i3_entry_reg*RID_W+:RID_W] == dq_commit_rid)
      && (commit_slot_of_entry == commit_slot));

  a_held_not_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pool_free_reg[read_entry] || (read_count == '0));

  a_orphan_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      orphan_reg[read_entry] |-> (read_count != '0) && !pool_free_reg[read_entry]);

  a_offer_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid_reg |-> (hold_count_reg[dd_pool_idx*HOLD_W+:HOLD_W] == '0) && !orphan_reg[dd_pool_idx]);

  a_commit_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_commit_new |-> (hold_count_reg[dq_commit_pool*HOLD_W+:HOLD_W] == '0)
      && !orphan_reg[dq_commit_pool]);

  a_replay_free :
  assert property (@(posedge clk) disable iff (!rst_n) int'(dd_rpl_free) + int'(replay_count) == REPLAY_DEPTH);

  a_replay_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dd_rpl_valid && !rs_rpl_ready |=> dd_rpl_valid && $stable(
      dd_rpl_rid
  ) && $stable(
      dd_rpl_seq
  ) && $stable(
      dd_rpl_status
  ));

  a_replay_status :
  assert property (@(posedge clk) disable iff (!rst_n) dd_rpl_valid |-> dd_rpl_status <= 3'd2);

  // CORNERS
  c_replay :
  cover property (@(posedge clk) disable iff (!rst_n) replay_read);

  c_reserve_limit :
  cover property (@(posedge clk) disable iff (!rst_n) dq_valid && (int'(free_total) <= POOL_RESERVE));

  c_commit_bypass :
  cover property (@(posedge clk) disable iff (!rst_n)
      dq_valid && dq_commit_new && (dq_rid == dq_commit_rid) && (dq_seq == dq_commit_seq));

  c_offer_late :
  cover property (@(posedge clk) disable iff (!rst_n) dq_valid && !offer_early && dd_pool_ok);

  c_replay_full :
  cover property (@(posedge clk) disable iff (!rst_n) replay_full);

  c_replay_orphan :
  cover property (@(posedge clk) disable iff (!rst_n) replay_read && orphan_reg[read_entry]);

  // The replayed sequence is below the base, and its slot may be taken by the sequence 8 on.
  wire [SEQ_W-1:0] replay_dist = replay_head[SEQ_W-1:0] - base_reg[replay_rid*SEQ_W+:SEQ_W];

  c_replay_released :
  cover property (@(posedge clk) disable iff (!rst_n) replay_read && (int'(replay_dist) >= WINDOW));

endmodule

bind rfa_dedupe rfa_dedupe_sva #(
    .NUM_RID     (NUM_RID),
    .RID_W       (RID_W),
    .WINDOW      (WINDOW),
    .SLOT_W      (SLOT_W),
    .NUM_POOL    (NUM_POOL),
    .POOL_W      (POOL_W),
    .FREE_W      (FREE_W),
    .COUNT_W     (COUNT_W),
    .POOL_RESERVE(POOL_RESERVE),
    .REPLAY_DEPTH(REPLAY_DEPTH),
    .RPL_FREE_W  (RPL_FREE_W),
    .HOLD_W      (HOLD_W)
) u_rfa_dedupe_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .slot_state_reg  (slot_state_reg),
    .base_reg        (base_reg),
    .pool_free_reg   (pool_free_reg),
    .free_total      (free_total),
    .release_taken   (release_taken),
    .hold_count_reg  (hold_count_reg),
    .orphan_reg      (orphan_reg),
    .owner_rid_reg   (owner_rid_reg),
    .owner_slot_reg  (owner_slot_reg),
    .i3_hold_reg     (i3_hold_reg),
    .i3_entry_reg    (i3_entry_reg),
    .read_entry      (read_entry),
    .seq_is_base     (seq_is_base),
    .dq_valid        (dq_valid),
    .dq_rid          (dq_rid),
    .dq_seq          (dq_seq),
    .dq_commit_new   (dq_commit_new),
    .dq_commit_replay(dq_commit_replay),
    .dq_commit_rid   (dq_commit_rid),
    .dq_commit_seq   (dq_commit_seq),
    .dq_commit_pool  (dq_commit_pool),
    .dd_pool_ok      (dd_pool_ok),
    .dd_pool_ok_taken(dd_pool_ok_taken),
    .dd_pool_idx     (dd_pool_idx),
    .offer_valid_reg (offer_valid_reg),
    .offer_early     (offer_early),
    .dd_rpl_free     (dd_rpl_free),
    .replay_full     (u_replay.replay_full),
    .replay_count    (u_replay.replay_count),
    .cap_fire        (cap_fire),
    .replay_read     (replay_read),
    .replay_head     (u_replay.replay_head),
    .rs_cap_rid      (rs_cap_rid),
    .rs_cap_slot     (cap_slot),
    .rs_cap_pool     (rs_cap_pool),
    .rs_cancel_valid (rs_cancel_valid),
    .rs_cancel_rid   (rs_cancel_rid),
    .rs_cancel_slot  (cancel_slot),
    .rs_cancel_pool  (rs_cancel_pool),
    .dd_rpl_valid    (dd_rpl_valid),
    .rs_rpl_ready    (rs_rpl_ready),
    .dd_rpl_rid      (dd_rpl_rid),
    .dd_rpl_seq      (dd_rpl_seq),
    .dd_rpl_status   (dd_rpl_status)
);
