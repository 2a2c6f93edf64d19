// Assertions for rfa_parity_gen.
module rfa_parity_gen_sva #(
    parameter integer W = 64,
    parameter integer PAR_W = 2
) (
    input wire [    W-1:0] data,
    input wire [PAR_W-1:0] par
);

  // PARAMETERS
  initial begin
    assert (PAR_W == (W + 31) / 32)
    else $error("PAR_W overridden");
  end

  // EVEN SLICES
  // The generator has no clock, so this is an immediate assertion on every settle.
  always_comb begin
    a_total_parity : assert ((^data) == (^par));
  end

endmodule

bind rfa_parity_gen rfa_parity_gen_sva #(
    .W    (W),
    .PAR_W(PAR_W)
) u_rfa_parity_gen_sva (
    .data(data),
    .par (par)
);
