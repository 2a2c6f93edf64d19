// Extended Hamming SECDED encoder.
`include "rfa_widths.vh"
module rfa_secded_enc #(
    parameter integer DATA_W  = 64,
    parameter integer CHECK_W = 8
) (
    input  wire [ DATA_W-1:0] data,
    output wire [CHECK_W-1:0] check
);

  `include "rfa_defs.vh"

  // Check bit j covers the data bits whose Hamming position has bit j set. Data bits take
  // positions 3, 5, 6, 7, 9 and so on, skipping the powers of two. The top check bit is
  // the parity of the whole word, so an all-zero word with all-zero checks is clean.
  localparam integer HAM_W = CHECK_W - 1;

  function [DATA_W-1:0] cover_mask;
    input integer bit_index;
    integer i;
    integer position;
    begin
      cover_mask = {DATA_W{1'b0}};
      position   = 1;
      for (i = 0; i < DATA_W; i = i + 1) begin
        position = position + 1;
        while ((position & (position - 1)) == 0) begin
          position = position + 1;
        end
        cover_mask[i] = ((position >> bit_index) & 1) != 0;
      end
    end
  endfunction

  // HAMMING CHECKS
  wire [HAM_W-1:0] hamming;

  genvar j;
  generate
    for (j = 0; j < HAM_W; j = j + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = cover_mask(j);
      assign hamming[j] = ^(data & MASK);
    end
  endgenerate

  // OVERALL PARITY
  assign check = {(^data) ^ (^hamming), hamming};

endmodule
