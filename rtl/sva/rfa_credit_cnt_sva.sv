// Assertions for rfa_credit_cnt.
module rfa_credit_cnt_sva #(
    parameter integer INIT = 8,
    parameter integer MAX = 8,
    parameter integer COUNT_W = 4
) (
    input wire               clk,
    input wire               rst_n,
    input wire               credit,
    input wire               send,
    input wire               has_credit,
    input wire [COUNT_W-1:0] count
);

  // PARAMETERS
  initial begin
    assert ((INIT >= 0) && (INIT <= MAX) && (MAX > 0))
    else $error("INIT must lie in 0..MAX");
    assert (COUNT_W == $clog2(MAX + 1))
    else $error("COUNT_W overridden");
  end

  // STARTUP
  // The simulator can see the random initial clock as a rising edge at time zero, before
  // the testbench has driven its inputs, so that edge is not checked.

  // SEND AND RETURN
  a_send_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) send |-> has_credit);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (credit && !send) |-> (int'(count) < MAX));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) int'(count) <= MAX);

  a_reset_value :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |=> (int'(count) == INIT));

  a_has_credit_flag :
  assert property (@(posedge clk) disable iff ($time == 0) has_credit == (count != '0));

  // CORNERS
  c_empty_then_credit :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) !has_credit ##1 credit);

  c_send_and_credit :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) send && credit);

endmodule

bind rfa_credit_cnt rfa_credit_cnt_sva #(
    .INIT   (INIT),
    .MAX    (MAX),
    .COUNT_W(COUNT_W)
) u_rfa_credit_cnt_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .credit    (credit),
    .send      (send),
    .has_credit(has_credit),
    .count     (count)
);
