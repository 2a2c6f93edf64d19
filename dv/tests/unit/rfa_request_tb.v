// Request stage of rfa_ingress and rfa_dedupe joined for the unit bench.
`include "rfa_widths.vh"
module rfa_request_tb (
    input wire clk,
    input wire rst_n,

    // REQUEST LINK
    input  wire                      s_req_valid,
    input  wire [    `RFA_REQ_W-1:0] s_req_flit,
    input  wire [`RFA_REQ_PAR_W-1:0] s_req_par,
    output wire                      s_req_credit,

    // TRACKER AND SYNC ROOM
    input wire tr_alloc_ok,
    input wire tr_alloc_two_ok,
    input wire sy_bar_ready,

    // ALLOCATION AND BARRIER OPERATIONS (I3)
    output wire                   lk_valid,
    output wire                   lk_admit,
    output wire                   lk_alloc,
    output wire                   al_valid,
    output wire [ `RFA_RID_W-1:0] al_rid,
    output wire [ `RFA_SEQ_W-1:0] al_seq,
    output wire [`RFA_POOL_W-1:0] al_pool,
    output wire                   bo_valid,
    output wire [ `RFA_RID_W-1:0] bo_rid,
    output wire [ `RFA_SEQ_W-1:0] bo_seq,
    output wire [`RFA_POOL_W-1:0] bo_pool,

    // COMMITS
    output wire                   dq_commit_new,
    output wire                   dq_commit_replay,
    output wire [ `RFA_RID_W-1:0] dq_commit_rid,
    output wire [ `RFA_SEQ_W-1:0] dq_commit_seq,
    output wire [`RFA_POOL_W-1:0] dq_commit_pool,

    // IMMEDIATE RESPONSES
    output wire                     ig_imm_valid,
    output wire [   `RFA_RID_W-1:0] ig_imm_rid,
    output wire [   `RFA_SEQ_W-1:0] ig_imm_seq,
    output wire [`RFA_STATUS_W-1:0] ig_imm_status,
    input  wire                     rs_imm_ready,

    // CAPTURE, CANCEL AND REPLAY
    input  wire                     rs_cap_valid,
    input  wire [   `RFA_RID_W-1:0] rs_cap_rid,
    input  wire [   `RFA_SEQ_W-1:0] rs_cap_seq,
    input  wire [  `RFA_POOL_W-1:0] rs_cap_pool,
    input  wire [`RFA_STATUS_W-1:0] rs_cap_status,
    input  wire [ `RFA_VALUE_W-1:0] rs_cap_value,
    output wire                     dd_cap_ready,
    input  wire                     rs_cancel_valid,
    input  wire [   `RFA_RID_W-1:0] rs_cancel_rid,
    input  wire [   `RFA_SEQ_W-1:0] rs_cancel_seq,
    input  wire [  `RFA_POOL_W-1:0] rs_cancel_pool,
    output wire                     dd_rpl_valid,
    output wire [   `RFA_RID_W-1:0] dd_rpl_rid,
    output wire [   `RFA_SEQ_W-1:0] dd_rpl_seq,
    output wire [`RFA_STATUS_W-1:0] dd_rpl_status,
    output wire [ `RFA_VALUE_W-1:0] dd_rpl_value,
    input  wire                     rs_rpl_ready,

    // ERROR PULSES
    output wire ig_par_err,
    output wire ig_prot_err,
    output wire ig_ack_err
);

  `include "rfa_defs.vh"

  localparam integer BAR_OPND_W = RFA_BAR_W + RFA_GEN_W;

  wire [     RFA_LINE_W-1:0] lk_line;
  wire [      RFA_OPC_W-1:0] al_opc;
  wire [     RFA_SIZE_W-1:0] al_size;
  wire [     RFA_ADDR_W-1:0] al_addr;
  wire [     RFA_OPND_W-1:0] al_opnd;
  wire [      RFA_OPC_W-1:0] bo_opc;
  wire [     BAR_OPND_W-1:0] bo_opnd;
  wire                       dq_valid;
  wire [      RFA_RID_W-1:0] dq_rid;
  wire [      RFA_SEQ_W-1:0] dq_seq;
  wire [      RFA_SEQ_W-1:0] dq_ack;
  wire [ RFA_DQ_CLASS_W-1:0] dd_class;
  wire                       dd_pool_ok;
  wire                       dd_pool_ok_taken;
  wire [     RFA_POOL_W-1:0] dd_pool_idx;
  wire                       dd_ack_err;
  wire [RFA_RPL_FREE_W-1:0]  dd_rpl_free;
  wire [                1:0] dd_ce;
  wire [                1:0] dd_ue;
  wire [RFA_POOL_CHECK_W-1:0] dd_syndrome0;
  wire [RFA_POOL_CHECK_W-1:0] dd_syndrome1;
  wire [     RFA_POOL_W-1:0] dd_err_row;

  rfa_ingress u_ingress (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_req_valid     (s_req_valid),
      .s_req_flit      (s_req_flit),
      .s_req_par       (s_req_par),
      .s_req_credit    (s_req_credit),
      .lk_valid        (lk_valid),
      .lk_line         (lk_line),
      .lk_admit        (lk_admit),
      .lk_alloc        (lk_alloc),
      .tr_alloc_ok     (tr_alloc_ok),
      .tr_alloc_two_ok    (tr_alloc_two_ok),
      .al_valid        (al_valid),
      .al_rid          (al_rid),
      .al_seq          (al_seq),
      .al_opc          (al_opc),
      .al_size         (al_size),
      .al_addr         (al_addr),
      .al_opnd         (al_opnd),
      .al_pool         (al_pool),
      .dq_valid        (dq_valid),
      .dq_rid          (dq_rid),
      .dq_seq          (dq_seq),
      .dq_ack          (dq_ack),
      .dq_commit_new   (dq_commit_new),
      .dq_commit_replay(dq_commit_replay),
      .dq_commit_rid   (dq_commit_rid),
      .dq_commit_seq   (dq_commit_seq),
      .dq_commit_pool  (dq_commit_pool),
      .dd_class        (dd_class),
      .dd_pool_ok      (dd_pool_ok),
      .dd_pool_ok_taken(dd_pool_ok_taken),
      .dd_pool_idx     (dd_pool_idx),
      .dd_ack_err      (dd_ack_err),
      .dd_rpl_free     (dd_rpl_free),
      .sy_bar_ready    (sy_bar_ready),
      .bo_valid        (bo_valid),
      .bo_rid          (bo_rid),
      .bo_seq          (bo_seq),
      .bo_opc          (bo_opc),
      .bo_opnd         (bo_opnd),
      .bo_pool         (bo_pool),
      .ig_imm_valid    (ig_imm_valid),
      .ig_imm_rid      (ig_imm_rid),
      .ig_imm_seq      (ig_imm_seq),
      .ig_imm_status   (ig_imm_status),
      .rs_imm_ready    (rs_imm_ready),
      .ig_par_err      (ig_par_err),
      .ig_prot_err     (ig_prot_err),
      .ig_ack_err      (ig_ack_err)
  );

  rfa_dedupe u_dedupe (
      .clk             (clk),
      .rst_n           (rst_n),
      .dq_valid        (dq_valid),
      .dq_rid          (dq_rid),
      .dq_seq          (dq_seq),
      .dq_ack          (dq_ack),
      .dq_commit_new   (dq_commit_new),
      .dq_commit_replay(dq_commit_replay),
      .dq_commit_rid   (dq_commit_rid),
      .dq_commit_seq   (dq_commit_seq),
      .dq_commit_pool  (dq_commit_pool),
      .dd_class        (dd_class),
      .dd_pool_ok      (dd_pool_ok),
      .dd_pool_ok_taken(dd_pool_ok_taken),
      .dd_pool_idx     (dd_pool_idx),
      .dd_ack_err      (dd_ack_err),
      .dd_rpl_free     (dd_rpl_free),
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

  // Only the request stage outputs are checked here.
  wire unused_ok = &{1'b0, lk_line, al_opc, al_size, al_addr, al_opnd, bo_opc, bo_opnd, dd_ce,
                     dd_ue, dd_syndrome0, dd_syndrome1, dd_err_row};

endmodule
