// Checks, in the full unit, the pipeline behaviour that the rfa_cache_tags proof assumes.
`include "rfa_widths.vh"

module rfa_cache_env_sva #(
    parameter integer NUM_WAYS_ALL = `RFA_NUM_SET * `RFA_NUM_WAY,
    parameter integer INDEX_W = `RFA_SET_W + `RFA_WAY_W
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      rdo_accept_valid,
    input wire [       INDEX_W-1:0] rdo_accept_index,
    input wire                      rdo_read_valid,
    input wire [       INDEX_W-1:0] rdo_read_index,
    input wire [               1:0] rdo_read_kind,
    input wire                      scrub_pin_set,
    input wire [       INDEX_W-1:0] scrub_pin_set_index,
    input wire [NUM_WAYS_ALL*3-1:0] way_state,            // with the update records applied
    input wire [  NUM_WAYS_ALL-1:0] scrub_pin_reg,
    input wire                      scrub_record,         // scrub pin set record of the cycle
    input wire [       INDEX_W-1:0] scrub_record_index,
    input wire [  NUM_WAYS_ALL-1:0] way_pinned,
    input wire                      tr_miss_valid,
    input wire [    `RFA_SET_W-1:0] tr_miss_set,
    input wire                      tr_miss_new,
    input wire [  NUM_WAYS_ALL-1:0] er_quarantine,
    input wire                      ca_qrt_valid,
    input wire [       INDEX_W-1:0] ca_qrt_index
);

  localparam [2:0] WS_PEND = 3'd1;
  localparam [2:0] WS_VALID = 3'd2;
  localparam [2:0] WS_HELD = 3'd3;
  localparam [2:0] WS_SNOOPED = 3'd4;
  localparam [1:0] RK_VICTIM = 2'd0;

  // The unit testbench of rfa_cache reads lines back with victim read-outs of VALID ways,
  // so these checks are bound in the top level only. They read the way state that
  // rfa_cache_issue reads, and a scrub is in flight from its pin set record on.
  a_rdo_accept_state :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      rdo_accept_valid |-> (way_state[rdo_accept_index*3+:3] == WS_PEND)
      || (way_state[rdo_accept_index*3+:3] == WS_HELD)
      || (way_state[rdo_accept_index*3+:3] == WS_SNOOPED));

  a_rdo_accept_no_scrub :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      rdo_accept_valid |-> !scrub_pin_reg[rdo_accept_index]
      && !(scrub_record && (scrub_record_index == rdo_accept_index)));

  a_rdo_read_snooped :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      rdo_read_valid && (rdo_read_kind != RK_VICTIM) |-> way_state[rdo_read_index*3+:3] == WS_SNOOPED);

  a_scrub_on_valid :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      scrub_pin_set |-> (way_state[scrub_pin_set_index*3+:3] == WS_VALID)
      && !way_pinned[scrub_pin_set_index]);

  // The victim pick has no veto for a scrub start or a newly quarantined way, because of
  // these three rules.
  a_scrub_not_on_miss_set :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      scrub_pin_set && tr_miss_valid |->
      tr_miss_set != scrub_pin_set_index[INDEX_W-1:INDEX_W-`RFA_SET_W]);

  a_miss_shown_before :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      tr_miss_valid && !tr_miss_new |-> $past(
      tr_miss_valid
  ) && ($past(
      tr_miss_set
  ) == tr_miss_set));

  a_quarantine_requested :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ##1 (er_quarantine & ~$past(
      er_quarantine
  ) & ~($past(
      ca_qrt_valid
  ) ? (NUM_WAYS_ALL'(1) << $past(
      ca_qrt_index
  )) : '0)) == '0);

endmodule

bind rfa_top rfa_cache_env_sva u_rfa_cache_env_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .rdo_accept_valid   (u_cache.u_tags.rdo_accept_valid),
    .rdo_accept_index   (u_cache.u_tags.rdo_accept_index),
    .rdo_read_valid     (u_cache.u_tags.rdo_read_valid),
    .rdo_read_index     (u_cache.u_tags.rdo_read_index),
    .rdo_read_kind      (u_cache.u_tags.rdo_read_kind),
    .scrub_pin_set      (u_cache.u_tags.scrub_pin_set),
    .scrub_pin_set_index(u_cache.u_tags.scrub_pin_set_index),
    .way_state          (u_cache.u_tags.way_state),
    .scrub_pin_reg      (u_cache.u_tags.scrub_pin_reg),
    .scrub_record       (u_cache.u_tags.upd_valid[3]),
    .scrub_record_index (u_cache.u_tags.upd_index[3*(RFA_SET_W+RFA_WAY_W)+:RFA_SET_W+RFA_WAY_W]),
    .way_pinned         (u_cache.u_tags.way_pinned),
    .tr_miss_valid      (u_cache.u_tags.tr_miss_valid),
    .tr_miss_set        (u_cache.u_tags.tr_miss_line[RFA_SET_W-1:0]),
    .tr_miss_new        (u_cache.u_tags.tr_miss_new),
    .er_quarantine      (u_cache.u_tags.er_quarantine),
    .ca_qrt_valid       (u_cache.u_tags.ca_qrt_valid),
    .ca_qrt_index       ({u_cache.u_tags.ca_qrt_set, u_cache.u_tags.ca_qrt_way})
);
