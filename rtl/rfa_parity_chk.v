// Even parity check per 32-bit slice of a flit.
module rfa_parity_chk #(
    parameter integer W = 64,
    parameter integer PAR_W = (W + 31) / 32  // derived, leave at default
) (
    input  wire [    W-1:0] data,
    input  wire [PAR_W-1:0] par,
    output wire [PAR_W-1:0] slice_err,
    output wire             error
);

  `include "rfa_defs.vh"

  wire [PAR_W-1:0] expected;

  rfa_parity_gen #(
      .W(W)
  ) u_gen (
      .data(data),
      .par (expected)
  );

  assign slice_err = expected ^ par;
  assign error     = |slice_err;

endmodule
