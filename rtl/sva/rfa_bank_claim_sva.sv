// Issue progress of the oldest ready head while the banks hold it back.
`include "rfa_widths.vh"
module rfa_bank_claim_sva #(
    parameter integer BLOCKED_BOUND = 15
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  tr_claim_valid,
    input wire [`RFA_TRK_W-1:0] tr_claim_entry
);

  localparam integer COUNT_W = $clog2(BLOCKED_BOUND + 2);

  // CYCLES THE SAME HEAD HAS WAITED
  reg [COUNT_W-1:0] blocked_reg;
  reg [`RFA_TRK_W-1:0] entry_reg;
  reg claim_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      blocked_reg <= '0;
      claim_reg   <= 1'b0;
    end else begin
      claim_reg <= tr_claim_valid;
      if (!tr_claim_valid) begin
        blocked_reg <= '0;
      end else if (!claim_reg || (tr_claim_entry != entry_reg)) begin
        blocked_reg <= COUNT_W'(1);
      end else if (blocked_reg != '1) begin
        blocked_reg <= blocked_reg + 1'b1;
      end
    end
    entry_reg <= tr_claim_entry;
  end

  // PROPERTIES
  a_blocked_head_issues :
  assert property (@(posedge clk) disable iff (!rst_n) int'(blocked_reg) <= BLOCKED_BOUND);

  // CORNERS
  c_long_wait_ends :
  cover property (@(posedge clk) disable iff (!rst_n) int'(blocked_reg) >= 8 ##1 !tr_claim_valid);

endmodule

bind rfa_top rfa_bank_claim_sva u_rfa_bank_claim_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .tr_claim_valid(tr_claim_valid),
    .tr_claim_entry(tr_claim_entry)
);
