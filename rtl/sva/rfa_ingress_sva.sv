// Assertions for rfa_ingress.
`include "rfa_widths.vh"
module rfa_ingress_sva #(
    parameter integer FIFO_CNT_W = 4,
    parameter integer IMM_CNT_W  = 3,
    parameter integer BALANCE_W  = 10,
    parameter integer DQ_CLASS_W = 2
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     fifo_push,
    input wire                     fifo_full,
    input wire                     fifo_empty,
    input wire [   FIFO_CNT_W-1:0] fifo_count,
    input wire                     head_valid_reg,
    input wire                     head_fire,
    input wire [    BALANCE_W-1:0] balance_reg,
    input wire [    BALANCE_W-1:0] owed_reg,
    input wire                     credit_reg,
    input wire                     lk_valid,
    input wire                     lk_admit,
    input wire                     lk_alloc,
    input wire                     dq_valid,
    input wire                     i2_valid_reg,
    input wire [   `RFA_RID_W-1:0] i2_rid_reg,
    input wire [   `RFA_SEQ_W-1:0] i2_seq_reg,
    input wire                     seq_op,
    input wire                     i1_seq_op,
    input wire                     line_op,
    input wire [   DQ_CLASS_W-1:0] dd_class,
    input wire                     dd_pool_ok,
    input wire                     dd_pool_ok_taken,
    input wire                     tr_alloc_ok,
    input wire                     tr_alloc_two_ok,
    input wire                     admit,
    input wire                     imm_push,
    input wire                     imm_full,
    input wire [    IMM_CNT_W-1:0] imm_count,
    input wire                     dq_commit_new,
    input wire                     dq_commit_replay,
    input wire [   `RFA_RID_W-1:0] dq_commit_rid,
    input wire [   `RFA_SEQ_W-1:0] dq_commit_seq,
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

  wire copy_ahead = dq_commit_new && (dq_commit_rid == i2_rid_reg) && (dq_commit_seq == i2_seq_reg);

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
  )) - int'(credit_reg) >= -RFA_REQ_CREDITS) && (int'($signed(
      owed_reg
  )) - int'(credit_reg) <= RFA_REQ_CREDITS));

  // The owed count is the balance plus the flits in the buffer and the credit on the wire.
  a_owed_matches_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) int'($signed(
      owed_reg
  )) == int'($signed(
      balance_reg
  )) + int'(fifo_count) + int'(head_valid_reg) + int'(credit_reg));

  // REQUEST STAGE
  // The head leaves I1 in every cycle it is valid, and so does the flit in I2.
  a_head_moves :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid_reg |-> head_fire && dq_valid);

  a_i2_follows_head :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (i2_valid_reg == $past(head_valid_reg)));

  a_copy_behind_merged :
  assert property (@(posedge clk) disable iff (!rst_n) seq_op && copy_ahead |-> !admit && !imm_push);

  a_commit_new_class :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 dq_commit_new |-> $past(
      seq_op && (dd_class == RFA_DQ_NEW)
  ));

  a_commit_replay_class :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 dq_commit_replay |-> $past(
      seq_op && (dd_class == RFA_DQ_REPLAY)
  ));

  a_commit_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(dq_commit_new && dq_commit_replay));

  a_pool_flag_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit |-> (dq_commit_new ? dd_pool_ok_taken : dd_pool_ok));

  a_alloc_flag_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit && line_op |-> (al_valid ? tr_alloc_two_ok : tr_alloc_ok));

  a_admit_no_imm :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> !imm_push);

  // LOOKUP AND ALLOCATION
  a_lookup_from_head :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> head_valid_reg);

  a_alloc_is_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (al_valid || bo_valid) == dq_commit_new && (lk_alloc == al_valid));

  a_alloc_or_barrier :
  assert property (@(posedge clk) disable iff (!rst_n) !(al_valid && bo_valid));

  // IMMEDIATE QUEUE
  a_imm_room :
  assert property (@(posedge clk) disable iff (!rst_n) imm_push |-> !imm_full);

  // The launch rule keeps room for every flit in I1 and I2, so this holds in every cycle.
  a_imm_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(imm_count) + int'(seq_op) + int'(i1_seq_op) <= RFA_IMM_DEPTH);

  a_admit_sent :
  assert property (@(posedge clk) disable iff (!rst_n) lk_admit == (admit && line_op));

  a_alloc_follows_admit :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (lk_alloc == $past(lk_admit)));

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

  c_launch_held :
  cover property (@(posedge clk) disable iff (!rst_n) !fifo_empty && !head_valid_reg);

  c_imm_full :
  cover property (@(posedge clk) disable iff (!rst_n) imm_full);

  c_copy_behind :
  cover property (@(posedge clk) disable iff (!rst_n) seq_op && copy_ahead);

  // The request ahead takes the last entry the pool would give this one.
  c_pool_taken_flag :
  cover property (@(posedge clk) disable iff (!rst_n) seq_op && (dd_class == RFA_DQ_NEW) && !copy_ahead
      && dq_commit_new && dd_pool_ok && !dd_pool_ok_taken);

  c_withheld :
  cover property (@(posedge clk) disable iff (!rst_n) $signed(balance_reg) < 0);

endmodule

bind rfa_ingress rfa_ingress_sva #(
    .FIFO_CNT_W(FIFO_CNT_W),
    .IMM_CNT_W (IMM_CNT_W),
    .BALANCE_W (BALANCE_W),
    .DQ_CLASS_W(DQ_CLASS_W)
) u_rfa_ingress_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .fifo_push       (fifo_push),
    .fifo_full       (fifo_full),
    .fifo_empty      (fifo_empty),
    .fifo_count      (fifo_count),
    .head_valid_reg  (head_valid_reg),
    .head_fire       (head_fire),
    .balance_reg     (u_link_rx.g_balance.balance_reg),
    .owed_reg        (u_link_rx.g_sync.owed_reg),
    .credit_reg      (u_link_rx.credit_reg),
    .lk_valid        (lk_valid),
    .lk_admit        (lk_admit),
    .lk_alloc        (lk_alloc),
    .dq_valid        (dq_valid),
    .i2_valid_reg    (i2_valid_reg),
    .i2_rid_reg      (i2_rid_reg),
    .i2_seq_reg      (i2_seq_reg),
    .seq_op          (seq_op),
    .i1_seq_op       (i1_seq_op),
    .line_op         (line_op),
    .dd_class        (dd_class),
    .dd_pool_ok      (dd_pool_ok),
    .dd_pool_ok_taken(dd_pool_ok_taken),
    .tr_alloc_ok     (tr_alloc_ok),
    .tr_alloc_two_ok (tr_alloc_two_ok),
    .admit           (admit),
    .imm_push        (imm_push),
    .imm_full        (imm_full),
    .imm_count       (imm_count),
    .dq_commit_new   (dq_commit_new),
    .dq_commit_replay(dq_commit_replay),
    .dq_commit_rid   (dq_commit_rid),
    .dq_commit_seq   (dq_commit_seq),
    .al_valid        (al_valid),
    .bo_valid        (bo_valid),
    .ig_imm_valid    (ig_imm_valid),
    .ig_imm_rid      (ig_imm_rid),
    .ig_imm_seq      (ig_imm_seq),
    .ig_imm_status   (ig_imm_status),
    .rs_imm_ready    (rs_imm_ready),
    .s_req_credit    (s_req_credit)
);
