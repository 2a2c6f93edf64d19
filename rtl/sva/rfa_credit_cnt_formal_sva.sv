// Simulation twin of the rfa_credit_cnt proof: credits are conserved.
module rfa_credit_cnt_formal_sva #(
    parameter integer INIT    = 8,
    parameter integer MAX     = 8,
    parameter integer COUNT_W = 4
) (
    input wire               clk,
    input wire               rst_n,
    input wire               credit,
    input wire               send,
    input wire               has_credit,
    input wire [COUNT_W-1:0] count
);

  // RECEIVER BUFFERS WITHOUT A CREDIT
  // In use, or not yet granted (MAX - INIT at reset).
  reg [COUNT_W-1:0] used_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= COUNT_W'(MAX - INIT);
    end else begin
      used_reg <= used_reg + COUNT_W'(send) - COUNT_W'(credit);
    end
  end

  // PROPERTIES
  // The simulator can see the random initial clock as a rising edge at time zero, before
  // the testbench has driven its inputs, so that edge is not checked.
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) int'(count) <= MAX);

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      int'(count) + int'(used_reg) == MAX);

  a_has_credit_flag :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) has_credit == (count != '0));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      credit && !send |-> int'(count) < MAX);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) send && !credit |-> count != '0);

endmodule

bind rfa_credit_cnt rfa_credit_cnt_formal_sva #(
    .INIT   (INIT),
    .MAX    (MAX),
    .COUNT_W(COUNT_W)
) u_rfa_credit_cnt_formal_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .credit    (credit),
    .send      (send),
    .has_credit(has_credit),
    .count     (count)
);
