// Assertions for rfa_sync.
module rfa_sync_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         sy_bar_ready,
    input wire         bo_valid,
    input wire [  4:0] bo_opc,
    input wire         sy_cp_valid,
    input wire [  6:0] sy_cp_rid,
    input wire [  7:0] sy_cp_seq,
    input wire [  7:0] sy_cp_pool,
    input wire [  2:0] sy_cp_status,
    input wire [127:0] sy_cp_value,
    input wire         rs_sy_cp_ready,
    input wire         cfg_bar_stage_valid,
    input wire         sy_walk_done,
    input wire         sy_stage_busy,
    input wire         m_evt_valid,
    input wire [ 24:0] m_evt_flit,
    input wire [  7:0] sync_count,
    input wire [  3:0] op_count_reg,
    input wire         issue,
    input wire         wr_valid_reg,
    input wire         p2_valid_reg,
    input wire         p2_stage_reg,
    input wire         release_now,
    input wire         counted,
    input wire         fwd_wr,
    input wire         fwd_hist,
    input wire [  2:0] op_status,
    input wire         rel_full,
    input wire         rel_pop,
    input wire         wake_take,
    input wire         wake_valid
);

  localparam integer OP_LIMIT = 8;
  localparam [2:0] ST_OK = 3'd0;
  localparam [1:0] EVT_SYNC = 2'd2;

  // STARTUP
  // The simulator can see the random initial clock as a rising edge at time zero, before
  // the testbench has driven its inputs, so that edge is not checked.

  // BARRIER OP INTAKE
  a_bo_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) bo_valid |-> $past(
      sy_bar_ready
  ));

  a_bo_opcode :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    bo_valid |-> (bo_opc == 5'd14) || (bo_opc == 5'd15));

  a_op_limit :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) int'(op_count_reg) <= OP_LIMIT);

  a_ready_needs_walk :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) sy_bar_ready |-> sy_walk_done);

  // BARRIER RAM PORT
  a_no_issue_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !sy_walk_done |-> !issue);

  a_read_not_on_write :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) issue |-> !wr_valid_reg);

  a_walk_done_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) sy_walk_done |=> sy_walk_done);

  // COMPLETIONS
  a_cp_held :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    sy_cp_valid && !rs_sy_cp_ready |=> sy_cp_valid && $stable(
      {sy_cp_rid, sy_cp_seq, sy_cp_pool, sy_cp_status, sy_cp_value}
  ));

  a_cp_status :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    sy_cp_valid |-> (sy_cp_status <= 3'd2));

  a_cp_value_width :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    sy_cp_valid |-> (sy_cp_value[127:25] == '0));

  a_release_ok :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    p2_valid_reg && release_now |-> counted && (op_status == ST_OK) && !p2_stage_reg);

  a_release_room :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    p2_valid_reg && release_now |-> !rel_full || rel_pop);

  // STAGING
  a_stage_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    cfg_bar_stage_valid |-> sy_walk_done && !sy_stage_busy);

  a_stage_busy_follows :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    cfg_bar_stage_valid |=> sy_stage_busy);

  // EVENT LINK
  a_evt_one_source :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(rel_pop && wake_take));

  a_wake_pending :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wake_take |-> wake_valid);

  a_evt_kind :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    m_evt_valid |-> (m_evt_flit[1:0] != 2'd3));

  a_evt_sync_fields :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    m_evt_valid && (m_evt_flit[1:0] == EVT_SYNC) |-> (m_evt_flit[16:2] == '0));

  a_evt_sync_count :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    m_evt_valid && (m_evt_flit[1:0] == EVT_SYNC) |-> (m_evt_flit[24:17] == sync_count));

  // CORNERS
  c_forward_write :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) p2_valid_reg && fwd_wr && counted);

  c_forward_history :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) p2_valid_reg && fwd_hist && counted);

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) p2_valid_reg && release_now);

  c_not_ready :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) sy_walk_done && !sy_bar_ready);

endmodule

bind rfa_sync rfa_sync_sva u_rfa_sync_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .sy_bar_ready       (sy_bar_ready),
    .bo_valid           (bo_valid),
    .bo_opc             (bo_opc),
    .sy_cp_valid        (sy_cp_valid),
    .sy_cp_rid          (sy_cp_rid),
    .sy_cp_seq          (sy_cp_seq),
    .sy_cp_pool         (sy_cp_pool),
    .sy_cp_status       (sy_cp_status),
    .sy_cp_value        (sy_cp_value),
    .rs_sy_cp_ready     (rs_sy_cp_ready),
    .cfg_bar_stage_valid(cfg_bar_stage_valid),
    .sy_walk_done       (sy_walk_done),
    .sy_stage_busy      (sy_stage_busy),
    .m_evt_valid        (m_evt_valid),
    .m_evt_flit         (m_evt_flit),
    .sync_count         (sync_count),
    .op_count_reg       (op_count_reg),
    .issue              (issue),
    .wr_valid_reg       (wr_valid_reg),
    .p2_valid_reg       (p2_valid_reg),
    .p2_stage_reg       (p2_stage_reg),
    .release_now        (release_now),
    .counted            (counted),
    .fwd_wr             (fwd_wr),
    .fwd_hist           (fwd_hist),
    .op_status          (op_status),
    .rel_full           (rel_full),
    .rel_pop            (rel_pop),
    .wake_take          (wake_take),
    .wake_valid         (wake_valid)
);
