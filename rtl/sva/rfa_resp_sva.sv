// Assertions for rfa_resp.
module rfa_resp_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         cp_valid,
    input wire [  6:0] atom_count_reg,
    input wire [  2:0] bar_count_reg,
    input wire [  6:0] uncap_count_reg,
    input wire [  6:0] capd_count_reg,
    input wire [  6:0] rs_cq_free,
    input wire         cap_fire,
    input wire         cq_grant,
    input wire         credited_send,
    input wire         rs_cap_valid,
    input wire         dd_cap_ready,
    input wire [  6:0] rs_cap_rid,
    input wire [  7:0] rs_cap_seq,
    input wire [  7:0] rs_cap_pool,
    input wire         rs_rpl_ready,
    input wire         dd_rpl_valid,
    input wire         m_rsp_valid,
    input wire [145:0] m_rsp_flit,
    input wire [  7:0] sync_count,
    input wire         sy_cp_valid,
    input wire         rs_sy_cp_ready,
    input wire         tr_tret_valid,
    input wire         rs_tret_ready
);

  // QUEUE ROOM
  a_completion_room :
  assert property (@(posedge clk) disable iff (!rst_n) cp_valid |-> int'(atom_count_reg) < 64);

  a_queue_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(uncap_count_reg) + int'(capd_count_reg) == int'(atom_count_reg) + int'(bar_count_reg))
      && (int'(bar_count_reg) <= 4));

  a_free_report :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rs_cq_free) + int'(atom_count_reg) == 64);

  // CAPTURE BEFORE SEND
  a_send_captured :
  assert property (@(posedge clk) disable iff (!rst_n) cq_grant |-> (capd_count_reg != 7'd0) || cap_fire);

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
      m_rsp_valid && (m_rsp_flit[17:15] == 3'd7) |-> (m_rsp_flit[145:18] == '0)
      && (m_rsp_flit[6:0] == 7'd0));

  a_sync_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_valid && (m_rsp_flit[17:15] == 3'd7) |-> (m_rsp_flit[14:7] == sync_count));

  a_replay_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rs_rpl_ready && dd_rpl_valid |-> credited_send);

  // CORNERS
  c_cap_stall :
  cover property (@(posedge clk) disable iff (!rst_n) rs_cap_valid && !dd_cap_ready);

  c_barrier :
  cover property (@(posedge clk) disable iff (!rst_n) sy_cp_valid && rs_sy_cp_ready);

  c_timeout_retry :
  cover property (@(posedge clk) disable iff (!rst_n) tr_tret_valid && rs_tret_ready);

endmodule

bind rfa_resp rfa_resp_sva u_rfa_resp_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .cp_valid       (cp_valid),
    .atom_count_reg (atom_count_reg),
    .bar_count_reg  (bar_count_reg),
    .uncap_count_reg(uncap_count_reg),
    .capd_count_reg (capd_count_reg),
    .rs_cq_free     (rs_cq_free),
    .cap_fire       (cap_fire),
    .cq_grant       (cq_grant),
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
