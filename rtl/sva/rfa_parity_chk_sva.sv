// Assertions for rfa_parity_chk.
module rfa_parity_chk_sva #(
    parameter integer W = 64,
    parameter integer PAR_W = 2
) (
    input wire [    W-1:0] data,
    input wire [PAR_W-1:0] par,
    input wire [PAR_W-1:0] slice_err,
    input wire             error
);

  // PARAMETERS
  initial begin
    assert (PAR_W == (W + 31) / 32)
    else $error("PAR_W overridden");
  end

  // ERROR FLAG
  // The checker has no clock, so these are immediate assertions on every settle.
  always_comb begin
    a_error_is_any_slice : assert (error == (|slice_err));
    a_odd_total_flags : assert (((^data) ^ (^par)) == (^slice_err));
  end

endmodule

bind rfa_parity_chk rfa_parity_chk_sva #(
    .W    (W),
    .PAR_W(PAR_W)
) u_rfa_parity_chk_sva (
    .data     (data),
    .par      (par),
    .slice_err(slice_err),
    .error    (error)
);
