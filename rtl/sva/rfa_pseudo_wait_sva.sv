// Wait of a fill or read-out that only its bank slots hold back.
module rfa_pseudo_wait_sva #(
    parameter integer WAIT_BOUND = 34
) (
    input wire clk,
    input wire rst_n,
    input wire fill_again,
    input wire fill_ready_but_slot,
    input wire rdo_again,
    input wire rdo_ready_but_slot
);

  localparam integer COUNT_W = $clog2(WAIT_BOUND + 2);

  wire fill_waits = fill_again && fill_ready_but_slot;
  wire rdo_waits = rdo_again && rdo_ready_but_slot;

  // CYCLES WAITED
  reg [COUNT_W-1:0] fill_wait_reg;
  reg [COUNT_W-1:0] rdo_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_wait_reg <= '0;
      rdo_wait_reg  <= '0;
    end else begin
      if (!fill_waits) begin
        fill_wait_reg <= '0;
      end else if (fill_wait_reg != '1) begin
        fill_wait_reg <= fill_wait_reg + 1'b1;
      end
      if (!rdo_waits) begin
        rdo_wait_reg <= '0;
      end else if (rdo_wait_reg != '1) begin
        rdo_wait_reg <= rdo_wait_reg + 1'b1;
      end
    end
  end

  // PROPERTIES
  // Checked only while a request waits, because a unit bench can clock the checker before
  // it drives reset, and the counts start from random values.
  a_blocked_fill_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_waits |-> int'(fill_wait_reg) < WAIT_BOUND);

  a_blocked_rdo_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdo_waits |-> int'(rdo_wait_reg) < WAIT_BOUND);

  // CORNERS
  c_fill_claim_used :
  cover property (@(posedge clk) disable iff (!rst_n) int'(fill_wait_reg) >= 8 ##1 !fill_waits);

  c_rdo_claim_used :
  cover property (@(posedge clk) disable iff (!rst_n) int'(rdo_wait_reg) >= 8 ##1 !rdo_waits);

endmodule

bind rfa_cache_issue rfa_pseudo_wait_sva u_rfa_pseudo_wait_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .fill_again         (fill_again),
    .fill_ready_but_slot(fill_ready_but_slot),
    .rdo_again          (rdo_again),
    .rdo_ready_but_slot (rdo_ready_but_slot)
);
