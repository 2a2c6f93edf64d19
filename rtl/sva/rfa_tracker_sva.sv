// Assertions for rfa_tracker.
`include "rfa_widths.vh"

module rfa_tracker_sva #(
    parameter integer NUM_ENTRY = 64,
    parameter integer ENTRY_W   = 6
) (
    input wire        clk,
    input wire        rst_n,
    input wire        lk_valid,
    input wire        lk_alloc,
    input wire        tr_alloc_ok,
    input wire        al_valid,
    input wire [ENTRY_W-1:0] i2_entry,
    input wire [NUM_ENTRY-1:0] en_valid,
    input wire [NUM_ENTRY-1:0] en_head,
    input wire [NUM_ENTRY-1:0] en_queued,
    input wire [NUM_ENTRY-1:0] cam_hit,
    input wire [NUM_ENTRY-1:0] issue_request,
    input wire [NUM_ENTRY-1:0] issue_grant,
    input wire [NUM_ENTRY-1:0] miss_grant,
    input wire        is_valid,
    input wire        op_valid,
    input wire        rs_free_valid,
    input wire [ENTRY_W-1:0] rs_free_entry,
    input wire        tr_miss_valid,
    input wire [ENTRY_W-1:0] miss_chain,
    input wire        ca_miss_ack,
    input wire        tr_tret_valid,
    input wire [ENTRY_W-1:0] tr_tret_entry,
    input wire [`RFA_RID_W-1:0] tr_tret_rid,
    input wire [`RFA_SEQ_W-1:0] tr_tret_seq,
    input wire [`RFA_POOL_W-1:0] tr_tret_pool,
    input wire        rs_tret_ready,
    input wire [`RFA_VALUE_W/`RFA_GRAN_W-1:0] is_skip_read,
    input wire [`RFA_SIZE_W-1:0] is_size,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2:0] ca_ev_valid,                  // only the LOST channel is checked
    input wire [3*`RFA_SET_W-1:0] ca_ev_set,
    input wire [3*`RFA_WAY_W-1:0] ca_ev_way,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        ca_ev_lost_yield,
    input wire        tr_chain_end_valid,
    input wire [`RFA_SET_W+`RFA_WAY_W-1:0] chain_end_index,
    input wire        tr_press_valid,
    input wire [NUM_ENTRY-1:0] ch_valid,
    input wire [NUM_ENTRY-1:0] ch_has_way,
    input wire [NUM_ENTRY-1:0] ch_head_valid
);

  `include "rfa_defs.vh"

  localparam integer EV_LOST = 1;
  localparam integer GRAN_HI = 1;

  wire is_skip_high = is_skip_read[GRAN_HI];
  wire lost_valid = ca_ev_valid[EV_LOST];
  wire [RFA_SET_W+RFA_WAY_W-1:0] lost_index = {ca_ev_set[EV_LOST*RFA_SET_W+:RFA_SET_W],
                                                ca_ev_way[EV_LOST*RFA_WAY_W+:RFA_WAY_W]};

  // ALLOCATION
  a_alloc_follows_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (al_valid == $past(
      lk_valid && lk_alloc
  )));

  a_alloc_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) (lk_valid && lk_alloc) |-> tr_alloc_ok);

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) al_valid |-> !en_valid[i2_entry]);

  a_cam_one_chain_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> $onehot0(cam_hit));

  // ISSUE
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue_grant));

  a_pick_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_grant & ~issue_request) == '0);

  a_pick_is_queued_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issue_grant & ~(en_valid & en_head & en_queued)) == '0);

  a_head_is_queued :
  assert property (@(posedge clk) disable iff (!rst_n) (en_head & ~(en_valid & en_queued)) == '0);

  a_issue_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_grant != '0) |=> is_valid);

  a_skip_high_only_wide :
  assert property (@(posedge clk) disable iff (!rst_n) is_valid && (is_size != RFA_SIZE_128)
      |-> !is_skip_high);

  a_operands_three_later :
  assert property (@(posedge clk) disable iff (!rst_n) ##3 (op_valid == $past(is_valid, 3)));

  // FREE
  a_free_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_free_valid |-> en_valid[rs_free_entry] && !en_queued[rs_free_entry]);

  a_free_not_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_free_valid && tr_tret_valid |-> rs_free_entry != tr_tret_entry);

  // MISS REQUEST
  a_miss_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(miss_grant));

  a_miss_ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) ca_miss_ack |-> tr_miss_valid);

  a_miss_chain_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_miss_valid |-> ch_valid[miss_chain] && ch_head_valid[miss_chain]);

  // TIMEOUT RETRY HANDSHAKE
  a_tret_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_tret_valid && !rs_tret_ready |=> tr_tret_valid && $stable(
      tr_tret_entry
  ) && $stable(
      tr_tret_rid
  ) && $stable(
      tr_tret_seq
  ) && $stable(
      tr_tret_pool
  ));

  a_tret_entry_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_tret_valid |-> en_valid[tr_tret_entry] && !en_queued[tr_tret_entry]);

  // SET PRESSURE
  // A yield read-out takes the way from its chain, so no chain end may clear that way's
  // pin afterwards, when another chain may already hold it.
  a_no_end_after_yield :
  assert property (@(posedge clk) disable iff (!rst_n)
      lost_valid && ca_ev_lost_yield |=> !(tr_chain_end_valid
      && (chain_end_index == $past(
      lost_index
  ))));

  a_press_needs_chains :
  assert property (@(posedge clk) disable iff (!rst_n) tr_press_valid |-> $past(
      (ch_valid & ch_has_way) != '0
  ));

  // CORNERS
  c_yield_lost :
  cover property (@(posedge clk) disable iff (!rst_n) lost_valid && ca_ev_lost_yield);

  c_issue_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) is_valid ##1 is_valid);

  c_tret_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tr_tret_valid && !rs_tret_ready);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) !tr_alloc_ok);

endmodule

bind rfa_tracker rfa_tracker_sva #(
    .NUM_ENTRY(NUM_ENTRY),
    .ENTRY_W  (ENTRY_W)
) u_rfa_tracker_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .lk_valid          (lk_valid),
    .lk_alloc          (lk_alloc),
    .tr_alloc_ok       (tr_alloc_ok),
    .al_valid          (al_valid),
    .i2_entry          (i2_entry_reg),
    .en_valid          (en_valid_reg),
    .en_head           (en_head_reg),
    .en_queued         (en_queued_reg),
    .cam_hit           (u_chain.cam_hit),
    .issue_request     (u_pick.issue_request),
    .issue_grant       (u_pick.issue_grant),
    .miss_grant        (u_pick.miss_grant),
    .is_valid          (is_valid),
    .op_valid          (op_valid),
    .rs_free_valid     (rs_free_valid),
    .rs_free_entry     (rs_free_entry),
    .tr_miss_valid     (tr_miss_valid),
    .miss_chain        (u_chain.miss_chain_reg),
    .ca_miss_ack       (ca_miss_ack),
    .tr_tret_valid     (tr_tret_valid),
    .tr_tret_entry     (tr_tret_entry),
    .tr_tret_rid       (tr_tret_rid),
    .tr_tret_seq       (tr_tret_seq),
    .tr_tret_pool      (tr_tret_pool),
    .rs_tret_ready     (rs_tret_ready),
    .is_skip_read      (is_skip_read),
    .is_size           (is_size),
    .ca_ev_valid       (ca_ev_valid),
    .ca_ev_set         (ca_ev_set),
    .ca_ev_way         (ca_ev_way),
    .ca_ev_lost_yield  (ca_ev_lost_yield),
    .tr_chain_end_valid(tr_chain_end_valid),
    .chain_end_index   ({tr_chain_end_set, tr_chain_end_way}),
    .tr_press_valid    (tr_press_valid),
    .ch_valid          (u_chain.ch_valid_reg),
    .ch_has_way        (u_chain.ch_has_way_reg),
    .ch_head_valid     (u_chain.ch_head_valid_reg)
);
