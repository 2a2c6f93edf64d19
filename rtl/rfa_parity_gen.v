// Even parity per 32-bit slice of a flit.
module rfa_parity_gen #(
    parameter integer W = 64,
    parameter integer PAR_W = (W + 31) / 32  // derived, leave at default
) (
    input  wire [    W-1:0] data,
    output wire [PAR_W-1:0] par
);

  `include "rfa_defs.vh"

  localparam integer PADDED_W = PAR_W * 32;

  // The last slice is zero-extended.
  wire [PADDED_W-1:0] padded = {{(PADDED_W - W) {1'b0}}, data};

  genvar i;
  generate
    for (i = 0; i < PAR_W; i = i + 1) begin : g_slice
      assign par[i] = ^padded[32*i+:32];
    end
  endgenerate

endmodule
