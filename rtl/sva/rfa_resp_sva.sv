// Assertions for rfa_resp.
`include "rfa_widths.vh"
module rfa_resp_sva #(
    parameter integer CQ_CNT_W   = 7,
    parameter integer BAR_CNT_W  = 3,
    parameter integer IMM_WAIT   = 32,
    parameter integer IMM_WAIT_W = 6
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   cp_valid,
    input wire [   CQ_CNT_W-1:0] atom_count_reg,
    input wire [  BAR_CNT_W-1:0] bar_count_reg,
    input wire [   CQ_CNT_W-1:0] uncap_count_reg,
    input wire [   CQ_CNT_W-1:0] capd_count_reg,
    input wire [   CQ_CNT_W-1:0] rs_cq_free,
    input wire                   cap_fire,
    input wire                   cap_is_bar,
    input wire                   cq_grant,
    input wire                   snd_is_bar,
    input wire                   imm_grant,
    input wire                   imm_empty,
    input wire [ IMM_WAIT_W-1:0] imm_wait_reg,
    input wire                   credited_send,
    input wire                   rs_cap_valid,
    input wire                   dd_cap_ready,
    input wire [ `RFA_RID_W-1:0] rs_cap_rid,
    input wire [ `RFA_SEQ_W-1:0] rs_cap_seq,
    input wire [`RFA_POOL_W-1:0] rs_cap_pool,
    input wire                   rs_rpl_ready,
    input wire                   dd_rpl_valid,
    input wire                   m_rsp_valid,
    input wire [ `RFA_RSP_W-1:0] m_rsp_flit,
    input wire [ `RFA_SEQ_W-1:0] sync_count,
    input wire                   sy_cp_valid,
    input wire                   rs_sy_cp_ready,
    input wire                   tr_tret_valid,
    input wire                   rs_tret_ready
);

  `include "rfa_defs.vh"

  localparam integer BAR_SLOTS = 4;
  localparam integer RSP_STATUS = RFA_RSP_STATUS_LSB;
  localparam integer RSP_VALUE = RFA_RSP_VALUE_LSB;

  // QUEUE ROOM
  a_completion_room :
  assert property (@(posedge clk) disable iff (!rst_n) cp_valid |-> int'(atom_count_reg) < RFA_NUM_TRK);

  a_queue_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(uncap_count_reg) + int'(capd_count_reg) == int'(atom_count_reg) + int'(bar_count_reg))
      && (int'(bar_count_reg) <= BAR_SLOTS));

  a_free_report :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rs_cq_free) + int'(atom_count_reg) == RFA_NUM_TRK);

  // CAPTURE BEFORE SEND
  a_send_captured :
  assert property (@(posedge clk) disable iff (!rst_n) cq_grant |-> (capd_count_reg != '0) || cap_fire);

  a_capture_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_cap_valid && !dd_cap_ready |=> rs_cap_valid && $stable(
      rs_cap_rid
  ) && $stable(
      rs_cap_seq
  ) && $stable(
      rs_cap_pool
  ));

  // LINK
  a_sync_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_valid && (m_rsp_flit[RSP_STATUS+:RFA_STATUS_W] == RFA_ST_SYNC) |-> (m_rsp_flit[RFA_RSP_W-1:RSP_VALUE] == '0)
      && (m_rsp_flit[RFA_RSP_RID_LSB+:RFA_RID_W] == '0));

  a_sync_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_valid && (m_rsp_flit[RSP_STATUS+:RFA_STATUS_W] == RFA_ST_SYNC) |-> (m_rsp_flit[RFA_RSP_SEQ_LSB+:RFA_SEQ_W] == sync_count));

  a_replay_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rs_rpl_ready && dd_rpl_valid |-> credited_send);

  // SEND TURNS
  // Credited sends that went past a completion in the queue, a waiting captured atomic response
  // or an aged immediate response, counted from the first cycle it waits.
  localparam integer PASS_W = 4;
  localparam [PASS_W-1:0] PASS_MAX = {PASS_W{1'b1}};
  localparam integer ATOMIC_PASSES = 2 * BAR_SLOTS + 1;  // barriers, a forced RETRY before each

  reg [CQ_CNT_W-1:0] capd_bar_reg;  // captured barrier entries
  reg [PASS_W-1:0] cq_passed_reg;
  reg [PASS_W-1:0] atomic_passed_reg;
  reg [PASS_W-1:0] imm_passed_reg;

  wire imm_aged = !imm_empty && (imm_wait_reg == IMM_WAIT[IMM_WAIT_W-1:0]);
  wire atomic_send = cq_grant && !snd_is_bar;
  wire atomic_waits = (capd_count_reg != capd_bar_reg);
  wire queue_busy = (uncap_count_reg != '0) || (capd_count_reg != '0);

  function automatic [PASS_W-1:0] passed_next(input reset_count, input [PASS_W-1:0] count,
                                              input send);
    if (reset_count) passed_next = '0;
    else if (send && (count != PASS_MAX)) passed_next = count + 1'b1;
    else passed_next = count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      capd_bar_reg      <= '0;
      cq_passed_reg     <= '0;
      atomic_passed_reg <= '0;
      imm_passed_reg    <= '0;
    end else begin
      capd_bar_reg <= capd_bar_reg + CQ_CNT_W'(cap_fire && cap_is_bar)
                                   - CQ_CNT_W'(cq_grant && snd_is_bar);
      cq_passed_reg <= passed_next(!queue_busy || cq_grant, cq_passed_reg, credited_send);
      atomic_passed_reg <= passed_next(
          !atomic_waits || atomic_send, atomic_passed_reg, credited_send
      );
      imm_passed_reg <= passed_next(!imm_aged || imm_grant, imm_passed_reg, credited_send);
    end
  end

  a_completion_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_busy && credited_send && !cq_grant |-> cq_passed_reg == '0);

  a_atomic_send_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_waits && credited_send && !atomic_send |-> int'(atomic_passed_reg) < ATOMIC_PASSES);

  a_immediate_after_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      imm_aged && credited_send && !imm_grant |-> imm_passed_reg == '0);

  // CORNERS
  c_cap_stall :
  cover property (@(posedge clk) disable iff (!rst_n) rs_cap_valid && !dd_cap_ready);

  c_barrier :
  cover property (@(posedge clk) disable iff (!rst_n) sy_cp_valid && rs_sy_cp_ready);

  c_timeout_retry :
  cover property (@(posedge clk) disable iff (!rst_n) tr_tret_valid && rs_tret_ready);

  c_completion_beside_aged_immediate :
  cover property (@(posedge clk) disable iff (!rst_n) imm_aged && cq_grant);

  c_other_send_beside_aged_immediate :
  cover property (@(posedge clk) disable iff (!rst_n)
      imm_aged && credited_send && !imm_grant && !cq_grant);

endmodule

bind rfa_resp rfa_resp_sva #(
    .CQ_CNT_W  (CQ_CNT_W),
    .BAR_CNT_W (BAR_CNT_W),
    .IMM_WAIT  (IMM_WAIT),
    .IMM_WAIT_W(IMM_WAIT_W)
) u_rfa_resp_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .cp_valid       (cp_valid),
    .atom_count_reg (atom_count_reg),
    .bar_count_reg  (bar_count_reg),
    .uncap_count_reg(uncap_count_reg),
    .capd_count_reg (capd_count_reg),
    .rs_cq_free     (rs_cq_free),
    .cap_fire       (cap_fire),
    .cap_is_bar     (cap_entry[F_BAR]),
    .cq_grant       (cq_grant),
    .snd_is_bar     (snd_is_bar),
    .imm_grant      (imm_grant),
    .imm_empty      (imm_empty),
    .imm_wait_reg   (imm_wait_reg),
    .credited_send  (credited_send),
    .rs_cap_valid   (rs_cap_valid),
    .dd_cap_ready   (dd_cap_ready),
    .rs_cap_rid     (rs_cap_rid),
    .rs_cap_seq     (rs_cap_seq),
    .rs_cap_pool    (rs_cap_pool),
    .rs_rpl_ready   (rs_rpl_ready),
    .dd_rpl_valid   (dd_rpl_valid),
    .m_rsp_valid    (m_rsp_valid),
    .m_rsp_flit     (m_rsp_flit),
    .sync_count     (sync_count),
    .sy_cp_valid    (sy_cp_valid),
    .rs_sy_cp_ready (rs_sy_cp_ready),
    .tr_tret_valid  (tr_tret_valid),
    .rs_tret_ready  (rs_tret_ready)
);
