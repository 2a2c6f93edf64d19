// Assertions for rfa_secded_dec.
module rfa_secded_dec_sva #(
    parameter integer DATA_W  = 64,
    parameter integer CHECK_W = 8
) (
    input wire [ DATA_W-1:0] data_in,
    input wire [ DATA_W-1:0] data_out,
    input wire [CHECK_W-1:0] syndrome,
    input wire               single_err,
    input wire               double_err
);

  // FLAGS
  // The decoder has no clock, so these are immediate assertions on every settle.
  always_comb begin
    a_flags_exclusive : assert (!(single_err && double_err));
    a_clean_passes :
    assert ((syndrome != '0) || (!single_err && !double_err && (data_out == data_in)));
    a_flip_only_on_single : assert (single_err || (data_out == data_in));
    a_at_most_one_flip : assert ($countones(data_out ^ data_in) <= 1);
  end

endmodule

bind rfa_secded_dec rfa_secded_dec_sva #(
    .DATA_W (DATA_W),
    .CHECK_W(CHECK_W)
) u_rfa_secded_dec_sva (
    .data_in   (data_in),
    .data_out  (data_out),
    .syndrome  (syndrome),
    .single_err(single_err),
    .double_err(double_err)
);
