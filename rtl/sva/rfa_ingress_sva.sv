// Assertions for rfa_ingress.
`include "rfa_widths.vh"
module rfa_ingress_sva #(
    parameter integer FIFO_CNT_W = 4,
    parameter integer BALANCE_W  = 10,
    parameter integer DQ_CLASS_W = 2
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     fifo_push,
    input wire                     fifo_full,
    input wire [   FIFO_CNT_W-1:0] fifo_count,
    input wire                     head_valid_reg,
    input wire                     head_fire,
    input wire                     need_imm,
    input wire [    BALANCE_W-1:0] balance_reg,
    input wire [    BALANCE_W-1:0] owed_reg,
    input wire                     lk_valid,
    input wire                     lk_alloc,
    input wire                     dq_valid,
    input wire                     dq_ack_only,
    input wire                     dq_commit_new,
    input wire                     dq_commit_replay,
    input wire [   DQ_CLASS_W-1:0] dd_class,
    input wire                     dd_pool_ok,
    input wire                     dd_rpl_room,
    input wire                     al_valid,
    input wire                     bo_valid,
    input wire                     ig_imm_valid,
    input wire [   `RFA_RID_W-1:0] ig_imm_rid,
    input wire [   `RFA_SEQ_W-1:0] ig_imm_seq,
    input wire [`RFA_STATUS_W-1:0] ig_imm_status,
    input wire                     rs_imm_ready,
    input wire                     s_req_credit
);

  `include "rfa_defs.vh"

  // Credit balance limits, well inside the signed range of the register
  localparam integer BALANCE_LOW = 256;
  localparam integer BALANCE_HIGH = 300;

  // INPUT BUFFER
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full);

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_count) + int'(head_valid_reg) <= RFA_REQ_CREDITS);

  a_credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n) (int'($signed(
      balance_reg
  )) >= -BALANCE_LOW) && (int'($signed(
      balance_reg
  )) <= BALANCE_HIGH));

  a_owed_range :
  assert property (@(posedge clk) disable iff (!rst_n) (int'($signed(
      owed_reg
  )) >= -RFA_REQ_CREDITS) && (int'($signed(
      owed_reg
  )) <= RFA_REQ_CREDITS));

  // The owed count is the balance plus the flits in the buffer.
  a_owed_matches_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) int'($signed(
      owed_reg
  )) == int'($signed(
      balance_reg
  )) + int'(fifo_count) + int'(head_valid_reg));

  a_fire_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_fire |-> head_valid_reg);

  // DEDUPE COMMITS
  a_commit_new_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_commit_new |-> dq_valid && !dq_ack_only && (dd_class == RFA_DQ_NEW) && dd_pool_ok);

  a_commit_replay_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_commit_replay |-> dq_valid && !dq_ack_only && (dd_class == RFA_DQ_REPLAY) && dd_rpl_room);

  a_commit_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(dq_commit_new && dq_commit_replay));

  a_commit_no_imm :
  assert property (@(posedge clk) disable iff (!rst_n) (dq_commit_new || dq_commit_replay) |-> !need_imm);

  // LOOKUP AND ALLOCATION
  a_alloc_needs_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) lk_alloc |-> lk_valid && dq_commit_new);

  a_alloc_follows_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (al_valid == $past(lk_alloc)));

  a_alloc_or_barrier :
  assert property (@(posedge clk) disable iff (!rst_n) !(al_valid && bo_valid));

  // IMMEDIATE HANDSHAKE
  a_imm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_imm_valid && !rs_imm_ready |=> ig_imm_valid && $stable(
      ig_imm_rid
  ) && $stable(
      ig_imm_seq
  ) && $stable(
      ig_imm_status
  ));

  a_imm_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_imm_valid |-> (ig_imm_status == RFA_ST_RETRY) || (ig_imm_status == RFA_ST_PROT_ERR));

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_req_credit || $past(rst_n));

  // CORNERS
  // Every s_req credit in use. The FIFO never fills, because the head register holds one of
  // the flits.
  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(fifo_count) + int'(head_valid_reg) == RFA_REQ_CREDITS);

  c_imm_stall :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid_reg && !head_fire);

  c_withheld :
  cover property (@(posedge clk) disable iff (!rst_n) $signed(balance_reg) < 0);

endmodule

bind rfa_ingress rfa_ingress_sva #(
    .FIFO_CNT_W(FIFO_CNT_W),
    .BALANCE_W (BALANCE_W),
    .DQ_CLASS_W(DQ_CLASS_W)
) u_rfa_ingress_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .fifo_push       (fifo_push),
    .fifo_full       (fifo_full),
    .fifo_count      (fifo_count),
    .head_valid_reg  (head_valid_reg),
    .head_fire       (head_fire),
    .need_imm        (need_imm),
    .balance_reg     (u_link_rx.g_balance.balance_reg),
    .owed_reg        (u_link_rx.g_sync.owed_reg),
    .lk_valid        (lk_valid),
    .lk_alloc        (lk_alloc),
    .dq_valid        (dq_valid),
    .dq_ack_only     (dq_ack_only),
    .dq_commit_new   (dq_commit_new),
    .dq_commit_replay(dq_commit_replay),
    .dd_class        (dd_class),
    .dd_pool_ok      (dd_pool_ok),
    .dd_rpl_room     (dd_rpl_room),
    .al_valid        (al_valid),
    .bo_valid        (bo_valid),
    .ig_imm_valid    (ig_imm_valid),
    .ig_imm_rid      (ig_imm_rid),
    .ig_imm_seq      (ig_imm_seq),
    .ig_imm_status   (ig_imm_status),
    .rs_imm_ready    (rs_imm_ready),
    .s_req_credit    (s_req_credit)
);
