// Even parity check per 32-bit slice of a flit.
`include "rfa_widths.vh"
module rfa_parity_chk #(
    parameter integer W = 64,
    parameter integer SLICE_W = 32,  // link layer parity slice
    parameter integer PAR_W = (W + SLICE_W - 1) / SLICE_W  // derived, leave at default
) (
    input  wire [    W-1:0] data,
    input  wire [PAR_W-1:0] par,
    output wire [PAR_W-1:0] slice_err,
    output wire             error
);

  `include "rfa_defs.vh"

  wire [PAR_W-1:0] expected;

  rfa_parity_gen #(
      .W      (W),
      .SLICE_W(SLICE_W)
  ) u_gen (
      .data(data),
      .par (expected)
  );

  assign slice_err = expected ^ par;
  assign error     = |slice_err;

endmodule
