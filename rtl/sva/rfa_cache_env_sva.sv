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
    input wire [NUM_WAYS_ALL*3-1:0] state_reg,
    input wire [  NUM_WAYS_ALL-1:0] scrub_pin_reg,
    input wire [  NUM_WAYS_ALL-1:0] way_pinned
);

  localparam [2:0] WS_PEND = 3'd1;
  localparam [2:0] WS_VALID = 3'd2;
  localparam [2:0] WS_HELD = 3'd3;
  localparam [2:0] WS_SNOOPED = 3'd4;
  localparam [1:0] RK_VICTIM = 2'd0;

  // The unit testbench of rfa_cache reads lines back with victim read-outs of VALID ways,
  // so these checks are bound in the top level only.
  a_rdo_accept_state :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      rdo_accept_valid |-> (state_reg[rdo_accept_index*3+:3] == WS_PEND)
      || (state_reg[rdo_accept_index*3+:3] == WS_HELD)
      || (state_reg[rdo_accept_index*3+:3] == WS_SNOOPED));

  a_rdo_accept_no_scrub :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      rdo_accept_valid |-> !scrub_pin_reg[rdo_accept_index]);

  a_rdo_read_snooped :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      rdo_read_valid && (rdo_read_kind != RK_VICTIM) |-> state_reg[rdo_read_index*3+:3] == WS_SNOOPED);

  a_scrub_on_valid :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      scrub_pin_set |-> (state_reg[scrub_pin_set_index*3+:3] == WS_VALID)
      && !way_pinned[scrub_pin_set_index]);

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
    .state_reg          (u_cache.u_tags.state_reg),
    .scrub_pin_reg      (u_cache.u_tags.scrub_pin_reg),
    .way_pinned         (u_cache.u_tags.way_pinned)
);
