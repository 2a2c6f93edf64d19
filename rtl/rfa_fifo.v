// Flop FIFO with the head word on the output.
`include "rfa_widths.vh"
module rfa_fifo #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 32,
    parameter integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,  // derived, leave at default
    parameter integer COUNT_W = $clog2(DEPTH + 1)  // derived, leave at default
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    output wire [  WIDTH-1:0] head,
    output wire               full,
    output wire               empty,
    output wire [COUNT_W-1:0] count
);

  `include "rfa_defs.vh"

  localparam [PTR_W-1:0] LAST_PTR = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];

  // POINTERS AND COUNT
  reg [  PTR_W-1:0] wr_ptr_reg;
  reg [  PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [  PTR_W-1:0] wr_ptr_next;
  reg [  PTR_W-1:0] rd_ptr_next;
  reg [COUNT_W-1:0] count_next;

  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    count_next  = count_reg;

    if (push) begin
      wr_ptr_next = (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + PTR_ONE;
    end

    if (pop) begin
      rd_ptr_next = (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + PTR_ONE;
    end

    if (push && !pop) begin
      count_next = count_reg + COUNT_ONE;
    end else if (pop && !push) begin
      count_next = count_reg - COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg  <= count_next;
    end
  end

  // STORAGE
  reg [WIDTH-1:0] entry[0:DEPTH-1];

  always @(posedge clk) begin
    if (push) begin
      entry[wr_ptr_reg] <= push_data;
    end
  end

  // STATUS
  assign head  = entry[rd_ptr_reg];
  assign full  = (count_reg == COUNT_FULL);
  assign empty = (count_reg == {COUNT_W{1'b0}});
  assign count = count_reg;

endmodule
