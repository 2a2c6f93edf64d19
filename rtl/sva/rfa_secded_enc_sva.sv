// Assertions for rfa_secded_enc.
module rfa_secded_enc_sva #(
    parameter integer DATA_W  = 64,
    parameter integer CHECK_W = 8
) (
    input wire [ DATA_W-1:0] data,
    input wire [CHECK_W-1:0] check
);

  // CODE SIZE
  // The Hamming part must address every data and check position.
  initial begin
    assert ((1 << (CHECK_W - 1)) >= (DATA_W + CHECK_W))
    else $error("CHECK_W too small for DATA_W");
  end

  // EVEN CODEWORD
  // The encoder has no clock, so these are immediate assertions on every settle.
  always_comb begin
    a_even_codeword : assert (^{check, data} == 1'b0);
  end

endmodule

bind rfa_secded_enc rfa_secded_enc_sva #(
    .DATA_W (DATA_W),
    .CHECK_W(CHECK_W)
) u_rfa_secded_enc_sva (
    .data (data),
    .check(check)
);
