// Assertions for rfa_fifo.
module rfa_fifo_sva #(
    parameter integer DEPTH   = 4,
    parameter integer WIDTH   = 32,
    parameter integer PTR_W   = 2,
    parameter integer COUNT_W = 3
) (
    input wire               clk,
    input wire               rst_n,
    input wire               push,
    input wire               pop,
    input wire               full,
    input wire               empty,
    input wire [COUNT_W-1:0] count
);

  // PARAMETERS
  initial begin
    assert (DEPTH > 0 && WIDTH > 0)
    else $error("DEPTH and WIDTH must be positive");
    assert (PTR_W == ((DEPTH > 1) ? $clog2(DEPTH) : 1))
    else $error("PTR_W overridden");
    assert (COUNT_W == $clog2(DEPTH + 1))
    else $error("COUNT_W overridden");
  end

  // STARTUP
  // The simulator can see the random initial clock as a rising edge at time zero, before
  // the testbench has driven its inputs, so that edge is not checked.

  // HANDSHAKE
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) push |-> !full);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) pop |-> !empty);

  // COUNT
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) int'(count) <= DEPTH);

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) empty == (count == '0));

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) full == (int'(count) == DEPTH));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ##1 (count == $past(
      count
  ) + ($past(
      push
  ) ? 1 : 0) - ($past(
      pop
  ) ? 1 : 0)));

  // CORNERS
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) full);

  c_push_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) full && pop && !push ##1 push);

endmodule

bind rfa_fifo rfa_fifo_sva #(
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH),
    .PTR_W  (PTR_W),
    .COUNT_W(COUNT_W)
) u_rfa_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty),
    .count(count)
);
