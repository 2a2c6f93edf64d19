// Sender-side credit counter for one fabric channel.
`include "rfa_widths.vh"
module rfa_credit_cnt #(
    parameter integer INIT = 8,
    parameter integer MAX = 8,
    parameter integer COUNT_W = $clog2(MAX + 1)  // derived, leave at default
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               credit,      // one-cycle return pulse
    input  wire               send,
    output wire               has_credit,
    output wire [COUNT_W-1:0] count
);

  `include "rfa_defs.vh"

  localparam [COUNT_W-1:0] INIT_COUNT = INIT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;

  always @(*) begin
    count_next = count_reg;
    if (credit && !send) begin
      count_next = count_reg + ONE;
    end else if (send && !credit) begin
      count_next = count_reg - ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= INIT_COUNT;
    end else begin
      count_reg <= count_next;
    end
  end

  assign has_credit = (count_reg != {COUNT_W{1'b0}});
  assign count      = count_reg;

endmodule
