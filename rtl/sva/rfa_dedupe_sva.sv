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
    parameter integer POOL_RESERVE = 64
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire [NUM_RID*WINDOW*2-1:0] slot_state_reg,
    input wire [        NUM_POOL-1:0] pool_free_reg,
    input wire [          FREE_W-1:0] free_count_reg,
    input wire [          POOL_W-1:0] pick_reg,
    input wire                        pick_valid_reg,
    input wire                        reserve,
    input wire                        dq_valid,
    input wire                        dq_commit_new,
    input wire                        dq_commit_replay,
    input wire [                 1:0] dd_class,
    input wire                        dd_pool_ok,
    input wire                        dd_rpl_room,
    input wire                        cap_fire,
    input wire                        replay_read,
    input wire [           RID_W-1:0] rs_cap_rid,
    input wire [          SLOT_W-1:0] rs_cap_slot,
    input wire [          POOL_W-1:0] rs_cap_pool,
    input wire                        rs_cancel_valid,
    input wire [           RID_W-1:0] rs_cancel_rid,
    input wire [          SLOT_W-1:0] rs_cancel_slot,
    input wire [          POOL_W-1:0] rs_cancel_pool,
    input wire                        dd_rpl_valid,
    input wire                        rs_rpl_ready,
    input wire [           RID_W-1:0] dd_rpl_rid,
    input wire [      `RFA_SEQ_W-1:0] dd_rpl_seq,
    input wire [   `RFA_STATUS_W-1:0] dd_rpl_status
);

  localparam [1:0] SLOT_IN_FLIGHT = 2'd1;

  wire [1:0] cap_state = slot_state_reg[rs_cap_rid*WINDOW*2+rs_cap_slot*2+:2];
  wire [1:0] cancel_state = slot_state_reg[rs_cancel_rid*WINDOW*2+rs_cancel_slot*2+:2];

  // POOL ACCOUNTING
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_reg == $countones(pool_free_reg));

  a_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_reg |-> pool_free_reg[pick_reg]);

  a_reserve_pick :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> pick_valid_reg && dd_pool_ok);

  // COMMITS
  a_commit_new :
  assert property (@(posedge clk) disable iff (!rst_n) dq_commit_new |-> dq_valid && (dd_class == 2'd0));

  a_commit_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_commit_replay |-> dq_valid && (dd_class == 2'd2) && dd_rpl_room);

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

  // REPLAY HANDSHAKE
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
  cover property (@(posedge clk) disable iff (!rst_n) dq_valid && (int'(free_count_reg) <= POOL_RESERVE));

endmodule

bind rfa_dedupe rfa_dedupe_sva #(
    .NUM_RID     (NUM_RID),
    .RID_W       (RID_W),
    .WINDOW      (WINDOW),
    .SLOT_W      (SLOT_W),
    .NUM_POOL    (NUM_POOL),
    .POOL_W      (POOL_W),
    .FREE_W      (FREE_W),
    .POOL_RESERVE(POOL_RESERVE)
) u_rfa_dedupe_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .slot_state_reg  (slot_state_reg),
    .pool_free_reg   (pool_free_reg),
    .free_count_reg  (free_count_reg),
    .pick_reg        (pick_reg),
    .pick_valid_reg  (pick_valid_reg),
    .reserve         (reserve),
    .dq_valid        (dq_valid),
    .dq_commit_new   (dq_commit_new),
    .dq_commit_replay(dq_commit_replay),
    .dd_class        (dd_class),
    .dd_pool_ok      (dd_pool_ok),
    .dd_rpl_room     (dd_rpl_room),
    .cap_fire        (cap_fire),
    .replay_read     (replay_read),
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
