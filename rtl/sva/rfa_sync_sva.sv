// Assertions for rfa_sync.
`include "rfa_widths.vh"
module rfa_sync_sva #(
    parameter integer OP_CNT_W = 4,
    parameter integer WORD_W = 25,
    parameter integer NUM_EVENT = 3
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            sy_bar_ready,
    input wire                            bo_valid,
    input wire [          `RFA_OPC_W-1:0] bo_opc,
    input wire                            sy_cp_valid,
    input wire [          `RFA_RID_W-1:0] sy_cp_rid,
    input wire [          `RFA_SEQ_W-1:0] sy_cp_seq,
    input wire [         `RFA_POOL_W-1:0] sy_cp_pool,
    input wire [       `RFA_STATUS_W-1:0] sy_cp_status,
    input wire [        `RFA_VALUE_W-1:0] sy_cp_value,
    input wire                            rs_sy_cp_ready,
    input wire                            cfg_bar_stage_valid,
    input wire                            sy_walk_done,
    input wire                            sy_stage_busy,
    input wire                            m_evt_valid,
    input wire [          `RFA_EVT_W-1:0] m_evt_flit,
    input wire [          `RFA_GEN_W-1:0] sync_count,
    input wire [            OP_CNT_W-1:0] op_count_reg,
    input wire                            issue,
    input wire                            wr_valid_reg,
    input wire                            p2_valid_reg,
    input wire                            p2_stage_reg,
    input wire                            release_now,
    input wire                            counted,
    input wire                            fwd_wr,
    input wire                            fwd_hist,
    input wire [       `RFA_STATUS_W-1:0] op_status,
    input wire                            rel_full,
    input wire                            rel_pop,
    input wire                            wake_take,
    input wire                            wake_valid,
    input wire                            ca_mon_valid,
    input wire [          `RFA_SET_W-1:0] ca_mon_set,
    input wire [          `RFA_WAY_W-1:0] ca_mon_way,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [           NUM_EVENT-1:0] ca_ev_valid,
    input wire [NUM_EVENT*`RFA_SET_W-1:0] ca_ev_set,
    input wire [NUM_EVENT*`RFA_WAY_W-1:0] ca_ev_way
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "rfa_defs.vh"

  localparam integer OP_LIMIT = 8;
  localparam [RFA_STATUS_W-1:0] ST_OK = RFA_ST_OK;
  localparam [1:0] EVT_SYNC = RFA_EVT_SYNC;
  localparam [1:0] EVT_UNUSED = 2'd3;
  localparam integer EVT_KIND_W = RFA_EVT_RID_LSB - RFA_EVT_KIND_LSB;
  localparam integer EV_LOST = 1;
  localparam integer EV_WRITE = 2;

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
    bo_valid |-> (bo_opc == RFA_OP_BAR_ARRIVE) || (bo_opc == RFA_OP_BAR_QUERY));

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
    sy_cp_valid |-> (sy_cp_status <= RFA_ST_POISONED));

  a_cp_value_width :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    sy_cp_valid |-> (sy_cp_value[RFA_VALUE_W-1:WORD_W] == '0));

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
    m_evt_valid |-> (m_evt_flit[RFA_EVT_KIND_LSB+:EVT_KIND_W] != EVT_UNUSED));

  a_evt_sync_fields :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    m_evt_valid && (m_evt_flit[RFA_EVT_KIND_LSB+:EVT_KIND_W] == EVT_SYNC) |-> (m_evt_flit[RFA_EVT_GEN_LSB-1:RFA_EVT_RID_LSB] == '0));

  a_evt_sync_count :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    m_evt_valid && (m_evt_flit[RFA_EVT_KIND_LSB+:EVT_KIND_W] == EVT_SYNC) |-> (m_evt_flit[RFA_EVT_GEN_LSB+:RFA_GEN_W] == sync_count));

  // MONITOR ARM
  // A loss in the cycle of an arm would be taken as ordered before the MON_ARM and miss
  // its wake. Read-outs wait for every atomic on the line, so the two never meet.
  a_no_loss_at_arm :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    ca_mon_valid && ca_ev_valid[EV_LOST] |-> ({ca_ev_set[EV_LOST*RFA_SET_W+:RFA_SET_W], ca_ev_way[EV_LOST*RFA_WAY_W+:RFA_WAY_W]} != {ca_mon_set, ca_mon_way}));

  // CORNERS
  c_forward_write :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) p2_valid_reg && fwd_wr && counted);

  c_forward_history :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) p2_valid_reg && fwd_hist && counted);

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) p2_valid_reg && release_now);

  c_write_at_arm :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
    ca_mon_valid && ca_ev_valid[EV_WRITE] && ({ca_ev_set[EV_WRITE*RFA_SET_W+:RFA_SET_W], ca_ev_way[EV_WRITE*RFA_WAY_W+:RFA_WAY_W]} == {ca_mon_set, ca_mon_way}));

  c_not_ready :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) sy_walk_done && !sy_bar_ready);

endmodule

bind rfa_sync rfa_sync_sva #(
    .OP_CNT_W (OP_CNT_W),
    .WORD_W   (WORD_W),
    .NUM_EVENT(NUM_EVENT)
) u_rfa_sync_sva (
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
    .wake_valid         (wake_valid),
    .ca_mon_valid       (ca_mon_valid),
    .ca_mon_set         (ca_mon_set),
    .ca_mon_way         (ca_mon_way),
    .ca_ev_valid        (ca_ev_valid),
    .ca_ev_set          (ca_ev_set),
    .ca_ev_way          (ca_ev_way)
);
