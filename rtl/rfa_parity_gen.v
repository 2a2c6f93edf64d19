// Even parity per 32-bit slice of a flit.
`include "rfa_widths.vh"
module rfa_parity_gen #(
    parameter integer W = 64,
    parameter integer SLICE_W = 32,  // link layer parity slice
    parameter integer PAR_W = (W + SLICE_W - 1) / SLICE_W  // derived, leave at default
) (
    input  wire [    W-1:0] data,
    output wire [PAR_W-1:0] par
);

  `include "rfa_defs.vh"

  localparam integer PADDED_W = PAR_W * SLICE_W;

  // The last slice is zero-extended.
  wire [PADDED_W-1:0] padded = {{(PADDED_W - W) {1'b0}}, data};

  genvar i;
  generate
    for (i = 0; i < PAR_W; i = i + 1) begin : g_slice
      assign par[i] = ^padded[SLICE_W*i+:SLICE_W];
    end
  endgenerate

endmodule
