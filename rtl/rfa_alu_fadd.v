// Three-stage IEEE 754 binary32 and binary64 adder, round to nearest even.
`include "rfa_widths.vh"
module rfa_alu_fadd #(
    parameter integer META_W = 8,
    parameter integer D_W = 64  // binary64, fixed
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              in_valid,
    input  wire              in_double,
    input  wire [   D_W-1:0] in_x,
    input  wire [   D_W-1:0] in_y,
    input  wire [META_W-1:0] in_meta,
    output wire              out_valid,
    output wire [   D_W-1:0] out_sum,
    output wire [META_W-1:0] out_meta
);

  `include "rfa_defs.vh"

  // FORMATS
  localparam integer S_W = D_W / 2;
  localparam integer EXP_W = 11;
  localparam integer FRAC_W = 52;
  localparam integer S_EXP_W = 8;
  localparam integer S_FRAC_W = 23;
  localparam integer GRS_W = 3;  // guard, round, sticky
  localparam integer SIG_W = 1 + FRAC_W + GRS_W;
  localparam integer SHIFT_W = $clog2(SIG_W);
  localparam integer ALIGN_PAD_W = 2 ** SHIFT_W;  // room for the largest shift

  // Fraction positions in the normalized significand
  localparam integer D_FRAC_LSB = GRS_W;
  localparam integer S_FRAC_LSB = SIG_W - 1 - S_FRAC_W;

  localparam [EXP_W-1:0] EXP_MAX_D = {EXP_W{1'b1}};
  localparam [EXP_W-1:0] EXP_MAX_S = {{(EXP_W - S_EXP_W) {1'b0}}, {S_EXP_W{1'b1}}};
  localparam [EXP_W-1:0] EXP_ONE = {{(EXP_W - 1) {1'b0}}, 1'b1};
  localparam [D_W-1:0] QNAN_D = 'h7FF8_0000_0000_0000;
  localparam [D_W-1:0] QNAN_S = 'h0000_0000_7FC0_0000;

  function [SHIFT_W-1:0] lead_zeros;
    input [SIG_W-1:0] value;
    integer k;
    begin
      lead_zeros = SIG_W[SHIFT_W-1:0];
      for (k = 0; k < SIG_W; k = k + 1) begin
        if (value[k]) begin
          lead_zeros = SIG_W[SHIFT_W-1:0] - 1'b1 - k[SHIFT_W-1:0];
        end
      end
    end
  endfunction

  // UNPACK
  // Binary32 is widened to the binary64 field layout with its fraction left-aligned, so
  // one datapath serves both and only the rounding position and exponent limit differ.
  wire x_sign = in_double ? in_x[D_W-1] : in_x[S_W-1];
  wire y_sign = in_double ? in_y[D_W-1] : in_y[S_W-1];
  wire [EXP_W-1:0] x_exp = in_double ? in_x[D_W-2:FRAC_W]
                         : {{(EXP_W - S_EXP_W) {1'b0}}, in_x[S_W-2:S_FRAC_W]};
  wire [EXP_W-1:0] y_exp = in_double ? in_y[D_W-2:FRAC_W]
                         : {{(EXP_W - S_EXP_W) {1'b0}}, in_y[S_W-2:S_FRAC_W]};
  wire [FRAC_W-1:0] x_frac = in_double ? in_x[FRAC_W-1:0]
                           : {in_x[S_FRAC_W-1:0], {(FRAC_W - S_FRAC_W) {1'b0}}};
  wire [FRAC_W-1:0] y_frac = in_double ? in_y[FRAC_W-1:0]
                           : {in_y[S_FRAC_W-1:0], {(FRAC_W - S_FRAC_W) {1'b0}}};
  wire [EXP_W-1:0] exp_max = in_double ? EXP_MAX_D : EXP_MAX_S;

  wire x_exp_max = x_exp == exp_max;
  wire y_exp_max = y_exp == exp_max;
  wire x_frac_zero = x_frac == {FRAC_W{1'b0}};
  wire y_frac_zero = y_frac == {FRAC_W{1'b0}};
  wire x_inf = x_exp_max && x_frac_zero;
  wire y_inf = y_exp_max && y_frac_zero;
  wire x_nan = x_exp_max && !x_frac_zero;
  wire y_nan = y_exp_max && !y_frac_zero;

  // ORDER BY MAGNITUDE
  wire x_big = {x_exp, x_frac} >= {y_exp, y_frac};
  wire [EXP_W-1:0] x_exp_eff = (x_exp == {EXP_W{1'b0}}) ? EXP_ONE : x_exp;
  wire [EXP_W-1:0] y_exp_eff = (y_exp == {EXP_W{1'b0}}) ? EXP_ONE : y_exp;
  wire [SIG_W-1:0] x_sig = {x_exp != {EXP_W{1'b0}}, x_frac, {GRS_W{1'b0}}};
  wire [SIG_W-1:0] y_sig = {y_exp != {EXP_W{1'b0}}, y_frac, {GRS_W{1'b0}}};
  wire [EXP_W-1:0] x_minus_y = x_exp_eff - y_exp_eff;
  wire [EXP_W-1:0] y_minus_x = y_exp_eff - x_exp_eff;

  wire [SIG_W-1:0] big_sig = x_big ? x_sig : y_sig;
  wire [SIG_W-1:0] small_sig = x_big ? y_sig : x_sig;
  wire [EXP_W-1:0] big_exp = x_big ? x_exp_eff : y_exp_eff;
  wire big_sign = x_big ? x_sign : y_sign;
  wire [EXP_W-1:0] exp_diff = x_big ? x_minus_y : y_minus_x;

  // ALIGN
  wire diff_wide = exp_diff[EXP_W-1:SHIFT_W] != {(EXP_W - SHIFT_W) {1'b0}};
  wire [SHIFT_W-1:0] align_shift = diff_wide ? {SHIFT_W{1'b1}} : exp_diff[SHIFT_W-1:0];
  wire [SIG_W+ALIGN_PAD_W-1:0] align_full = {small_sig, {ALIGN_PAD_W{1'b0}}} >> align_shift;
  wire align_sticky = |align_full[ALIGN_PAD_W-1:0];
  wire [SIG_W-1:0] small_aligned = {
    align_full[SIG_W+ALIGN_PAD_W-1:ALIGN_PAD_W+1], align_full[ALIGN_PAD_W] | align_sticky
  };

  // STAGE B REGISTER
  reg b_valid_reg;
  reg b_double_reg;
  reg b_sub_reg;
  reg b_sign_reg;
  reg b_nan_reg;
  reg b_inf_reg;
  reg b_inf_sign_reg;
  reg [EXP_W-1:0] b_exp_reg;
  reg [SIG_W-1:0] b_big_reg;
  reg [SIG_W-1:0] b_small_reg;
  reg [META_W-1:0] b_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      b_double_reg   <= in_double;
      b_sub_reg      <= x_sign ^ y_sign;
      b_sign_reg     <= big_sign;
      b_nan_reg      <= x_nan || y_nan || (x_inf && y_inf && (x_sign != y_sign));
      b_inf_reg      <= x_inf || y_inf;
      b_inf_sign_reg <= x_inf ? x_sign : y_sign;
      b_exp_reg      <= big_exp;
      b_big_reg      <= big_sig;
      b_small_reg    <= small_aligned;
      b_meta_reg     <= in_meta;
    end
  end

  // ADD AND COUNT
  wire [SIG_W:0] sum = b_sub_reg ? ({1'b0, b_big_reg} - {1'b0, b_small_reg})
                                 : ({1'b0, b_big_reg} + {1'b0, b_small_reg});

  // STAGE C REGISTER
  reg c_valid_reg;
  reg c_double_reg;
  reg c_sign_reg;
  reg c_nan_reg;
  reg c_inf_reg;
  reg c_inf_sign_reg;
  reg c_zero_reg;
  reg [EXP_W-1:0] c_exp_reg;
  reg [EXP_W-1:0] c_exp_limit_reg;  // largest left shift that keeps the exponent at 1
  reg [SHIFT_W-1:0] c_lead_reg;
  reg [SIG_W:0] c_sum_reg;
  reg [META_W-1:0] c_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
  end

  // An exact zero is +0 under round to nearest unless both addends are zeros of one sign.
  always @(posedge clk) begin
    if (b_valid_reg) begin
      c_double_reg    <= b_double_reg;
      c_sign_reg      <= (sum == {(SIG_W + 1) {1'b0}}) ? (b_sign_reg && !b_sub_reg) : b_sign_reg;
      c_nan_reg       <= b_nan_reg;
      c_inf_reg       <= b_inf_reg;
      c_inf_sign_reg  <= b_inf_sign_reg;
      c_zero_reg      <= sum == {(SIG_W + 1) {1'b0}};
      c_exp_reg       <= b_exp_reg;
      c_exp_limit_reg <= b_exp_reg - EXP_ONE;
      c_lead_reg      <= lead_zeros(sum[SIG_W-1:0]);
      c_sum_reg       <= sum;
      c_meta_reg      <= b_meta_reg;
    end
  end

  // NORMALIZE
  wire limit_small = c_exp_limit_reg < {{(EXP_W - SHIFT_W) {1'b0}}, c_lead_reg};
  wire [SHIFT_W-1:0] left_shift = limit_small ? c_exp_limit_reg[SHIFT_W-1:0] : c_lead_reg;
  wire [SIG_W-1:0] left_norm = c_sum_reg[SIG_W-1:0] << left_shift;
  wire [SIG_W-1:0] right_norm = {c_sum_reg[SIG_W:2], c_sum_reg[1] | c_sum_reg[0]};
  wire carry_out = c_sum_reg[SIG_W];
  wire [SIG_W-1:0] norm = carry_out ? right_norm : left_norm;
  wire [EXP_W:0] shift_wide = {{(EXP_W + 1 - SHIFT_W) {1'b0}}, left_shift};
  wire [EXP_W:0] exp_up = {1'b0, c_exp_reg} + 1'b1;
  wire [EXP_W:0] exp_down = {1'b0, c_exp_reg} - shift_wide;
  wire [EXP_W:0] exp_pre = carry_out ? exp_up : exp_down;
  wire [EXP_W-1:0] exp_field = norm[SIG_W-1] ? exp_pre[EXP_W-1:0] : {EXP_W{1'b0}};

  // ROUND AND PACK
  // The rounding increment is added to the packed exponent and fraction, so a carry out
  // of the fraction moves a subnormal to normal or the largest finite value to infinity.
  wire round_d = norm[D_FRAC_LSB-1]
               && (norm[D_FRAC_LSB] || (norm[D_FRAC_LSB-2:0] != {(D_FRAC_LSB - 1) {1'b0}}));
  wire round_s = norm[S_FRAC_LSB-1]
               && (norm[S_FRAC_LSB] || (norm[S_FRAC_LSB-2:0] != {(S_FRAC_LSB - 1) {1'b0}}));
  wire [D_W-2:0] packed_d = {exp_field, norm[SIG_W-2:D_FRAC_LSB]} + {{(D_W - 2) {1'b0}}, round_d};
  wire [S_W-2:0] packed_s = {exp_field[S_EXP_W-1:0], norm[SIG_W-2:S_FRAC_LSB]}
                          + {{(S_W - 2) {1'b0}}, round_s};
  wire overflow_d = exp_pre >= {1'b0, EXP_MAX_D};
  wire overflow_s = exp_pre >= {1'b0, EXP_MAX_S};

  reg [D_W-1:0] result;

  always @(*) begin
    if (c_double_reg) begin
      if (c_nan_reg) begin
        result = QNAN_D;
      end else if (c_inf_reg) begin
        result = {c_inf_sign_reg, EXP_MAX_D, {FRAC_W{1'b0}}};
      end else if (c_zero_reg) begin
        result = {c_sign_reg, {(D_W - 1) {1'b0}}};
      end else if (overflow_d) begin
        result = {c_sign_reg, EXP_MAX_D, {FRAC_W{1'b0}}};
      end else begin
        result = {c_sign_reg, packed_d};
      end
    end else begin
      if (c_nan_reg) begin
        result = QNAN_S;
      end else if (c_inf_reg) begin
        result = {{S_W{1'b0}}, c_inf_sign_reg, EXP_MAX_S[S_EXP_W-1:0], {S_FRAC_W{1'b0}}};
      end else if (c_zero_reg) begin
        result = {{S_W{1'b0}}, c_sign_reg, {(S_W - 1) {1'b0}}};
      end else if (overflow_s) begin
        result = {{S_W{1'b0}}, c_sign_reg, EXP_MAX_S[S_EXP_W-1:0], {S_FRAC_W{1'b0}}};
      end else begin
        result = {{S_W{1'b0}}, c_sign_reg, packed_s};
      end
    end
  end

  assign out_valid = c_valid_reg;
  assign out_sum   = result;
  assign out_meta  = c_meta_reg;

  wire unused_ok = &{1'b0, norm[SIG_W-1], c_exp_limit_reg[EXP_W-1:SHIFT_W]};

endmodule
