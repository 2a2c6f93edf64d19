// Atomic execution stages S8 to S12 with same-granule forwarding.
`include "rfa_widths.vh"
module rfa_alu #(
    parameter integer ENABLE_FP = 1,
    parameter integer ENABLE_CAS128 = 1,
    parameter integer TAG_W = `RFA_ALU_TAG_W,  // carried to the result untouched
    parameter integer NUM_OP_GRAN = `RFA_NUM_OP_GRAN,  // fixed
    parameter integer GRAN_ID_W = `RFA_SET_W + `RFA_WAY_W + `RFA_BANK_W,  // derived
    parameter integer OP_OFFSET_W = $clog2(
        NUM_OP_GRAN * `RFA_GRAN_W / 8
    )  // derived, leave at default
) (
    input wire clk,
    input wire rst_n,

    // OPERATION FROM THE CACHE PIPELINE
    input wire                               ax_valid,
    input wire [             `RFA_OPC_W-1:0] ax_opc,
    input wire [            `RFA_SIZE_W-1:0] ax_size,
    input wire [            OP_OFFSET_W-1:0] ax_offset,
    input wire [  NUM_OP_GRAN*GRAN_ID_W-1:0] ax_gran,
    input wire [NUM_OP_GRAN*`RFA_GRAN_W-1:0] ax_old_data,
    input wire [            NUM_OP_GRAN-1:0] ax_old_poison,
    input wire [            `RFA_OPND_W-1:0] ax_opnd,
    input wire                               ax_opnd_dbe,
    input wire [                  TAG_W-1:0] ax_tag,

    // WRITE TO THE CACHE PIPELINE (S10 INTEGER, S12 FADD)
    output wire                               xr_valid,
    output wire [  NUM_OP_GRAN*GRAN_ID_W-1:0] xr_gran,
    output wire [            NUM_OP_GRAN-1:0] xr_wr_en,
    output wire [NUM_OP_GRAN*`RFA_GRAN_W-1:0] xr_row,
    output wire [            NUM_OP_GRAN-1:0] xr_row_poison,
    output wire [          `RFA_STATUS_W-1:0] xr_status,
    output wire [                  TAG_W-1:0] xr_tag,

    // COMPLETION TO THE CACHE PIPELINE (S10)
    output wire                     xc_valid,
    output wire [`RFA_STATUS_W-1:0] xc_status,
    output wire [ `RFA_VALUE_W-1:0] xc_value,
    output wire [        TAG_W-1:0] xc_tag
);

  `include "rfa_defs.vh"

  localparam integer HALF_W = RFA_GRAN_W / 2;
  localparam integer GRAN_PAIR_W = NUM_OP_GRAN * GRAN_ID_W;
  localparam integer ROW_PAIR_W = NUM_OP_GRAN * RFA_GRAN_W;
  localparam integer FP_FLAGS_W = 5;  // poison, rewrite, noop, double, half
  localparam integer FP_META_W = GRAN_ID_W + TAG_W + RFA_GRAN_W + FP_FLAGS_W;
  localparam integer HALF_SEL = $clog2(HALF_W / 8);  // address bit of the upper word

  // Operand fields: compare or arithmetic operand, swap value, CAS128 swap value
  localparam integer CMP_LSB = 0;
  localparam integer SWAP_LSB = RFA_GRAN_W;
  localparam integer SWAP128_LSB = RFA_VALUE_W;

  // FADD flags at the bottom of the metadata
  localparam integer F_HALF = 0;
  localparam integer F_DOUBLE = 1;
  localparam integer F_NOOP = 2;
  localparam integer F_REWRITE = 3;
  localparam integer F_POISON = 4;
  localparam [HALF_W-1:0] HALF_ZERO = {HALF_W{1'b0}};

  // S8 DECODE
  wire s8_cas128 = (ENABLE_CAS128 != 0) && (ax_opc == RFA_OP_CAS128);
  wire s8_fadd = (ENABLE_FP != 0) && (ax_opc == RFA_OP_FADD);
  wire s8_size32 = ax_size == RFA_SIZE_32;
  wire s8_size64 = ax_size == RFA_SIZE_64;
  wire s8_lo_act = s8_cas128 || s8_size64 || !ax_offset[HALF_SEL];
  wire s8_hi_act = s8_cas128 || s8_size64 || ax_offset[HALF_SEL];
  wire s8_minmax = (ax_opc == RFA_OP_SMIN) || (ax_opc == RFA_OP_SMAX)
                || (ax_opc == RFA_OP_UMIN) || (ax_opc == RFA_OP_UMAX);
  wire s8_cond = (ax_opc == RFA_OP_CAS) || s8_cas128;
  wire s8_nowrite = (ax_opc == RFA_OP_LOAD) || (ax_opc == RFA_OP_MON_ARM);

  // Lane operands. A is the compare or arithmetic operand, B the swap value.
  wire [HALF_W-1:0] s8_a_lo = ax_opnd[CMP_LSB+:HALF_W];
  wire [HALF_W-1:0] s8_a_hi = s8_size32 ? ax_opnd[CMP_LSB+:HALF_W]
                            : ax_opnd[CMP_LSB+HALF_W+:HALF_W];
  wire [HALF_W-1:0] s8_b_lo = s8_cas128 ? ax_opnd[SWAP128_LSB+:HALF_W] : ax_opnd[SWAP_LSB+:HALF_W];
  wire [HALF_W-1:0] s8_b_hi = s8_cas128 ? ax_opnd[SWAP128_LSB+HALF_W+:HALF_W]
                            : s8_size32 ? ax_opnd[SWAP_LSB+:HALF_W]
                            : ax_opnd[SWAP_LSB+HALF_W+:HALF_W];

  // S9 AND RESULT REGISTERS
  reg s9_valid_reg;
  reg [RFA_OPC_W-1:0] s9_opc_reg;
  reg s9_size64_reg;
  reg s9_half_reg;  // addr[2] of a 32-bit operation
  reg s9_lo_act_reg;
  reg s9_hi_act_reg;
  reg s9_minmax_reg;
  reg s9_cond_reg;
  reg s9_nowrite_reg;
  reg s9_fadd_reg;
  reg s9_cas128_reg;
  reg s9_noop_reg;  // poisoned row or operand, nothing changes
  reg [GRAN_PAIR_W-1:0] s9_gran_reg;
  reg [TAG_W-1:0] s9_tag_reg;
  reg [HALF_W-1:0] s9_a_hi_reg;
  reg [HALF_W-1:0] s9_b_hi_reg;
  reg [HALF_W-1:0] s9_old_lo_reg;
  reg [HALF_W-1:0] s9_calc_lo_reg;
  reg s9_carry_reg;
  reg s9_lo_eq_reg;
  reg s9_lo_ltu_reg;
  reg s9_lo_lts_reg;
  reg [HALF_W-1:0] s9_old_hi_reg;
  reg s9_hi_fwd_reg;  // high half comes from the result register in S9
  reg s9_hi_slot_reg;
  reg [NUM_OP_GRAN-1:0] s9_poison_reg;
  reg [NUM_OP_GRAN-1:0] s9_rewrite_reg;  // uncorrectable read, rewrite with poison set

  // Tied to zero in a build without CAS128, so that no second-granule logic is left there.
  // The flag register is not reset, and only its loads keep it at zero in that build.
  wire s9_cas128 = (ENABLE_CAS128 != 0) && s9_cas128_reg;

  reg xr_valid_reg;
  reg xr_cas128_reg;
  reg [GRAN_PAIR_W-1:0] xr_gran_reg;
  reg [NUM_OP_GRAN-1:0] xr_wr_en_reg;
  reg [ROW_PAIR_W-1:0] xr_row_reg;
  reg [NUM_OP_GRAN-1:0] xr_poison_reg;
  reg [RFA_STATUS_W-1:0] xr_status_reg;
  reg [TAG_W-1:0] xr_tag_reg;

  reg xc_valid_reg;
  reg [RFA_STATUS_W-1:0] xc_status_reg;
  reg [RFA_VALUE_W-1:0] xc_value_reg;
  reg [TAG_W-1:0] xc_tag_reg;

  // Older rows by slot, as the younger operation sees them
  wire [HALF_W-1:0] s9_fwd_lo0;
  wire [HALF_W-1:0] s9_fwd_lo1;
  wire [NUM_OP_GRAN-1:0] s9_slot_live = {s9_valid_reg && s9_cas128, s9_valid_reg};
  wire [NUM_OP_GRAN-1:0] xr_slot_live = {xr_valid_reg && xr_cas128_reg, xr_valid_reg};

  // High half of a row forwarded one ahead, read from the result register in S9.
  wire [NUM_OP_GRAN*HALF_W-1:0] xr_hi_pair = {
    xr_row_reg[RFA_GRAN_W+HALF_W+:HALF_W], xr_row_reg[HALF_W+:HALF_W]
  };

  function [HALF_W-1:0] late_hi;
    input forwarded;
    input slot;
    input [HALF_W-1:0] old_hi;
    input [NUM_OP_GRAN*HALF_W-1:0] result_hi;
    begin
      if (!forwarded) begin
        late_hi = old_hi;
      end else if (slot) begin
        late_hi = result_hi[HALF_W+:HALF_W];
      end else begin
        late_hi = result_hi[0+:HALF_W];
      end
    end
  endfunction

  // S8 FORWARD, GRANULE 0
  wire [HALF_W-1:0] s8_old_lo;
  wire [HALF_W-1:0] s8_old_hi;
  wire s8_poison0;
  wire s8_hit1;
  wire s8_m1_s1;
  wire s8_hit0;

  rfa_alu_fwd u_fwd0 (
      .gran        (ax_gran[0+:GRAN_ID_W]),
      .s9_slot_live(s9_slot_live),
      .s9_gran     (s9_gran_reg),
      .s9_fwd_lo   ({s9_fwd_lo1, s9_fwd_lo0}),
      .s9_poison   (s9_poison_reg),
      .xr_slot_live(xr_slot_live),
      .xr_gran     (xr_gran_reg),
      .xr_row      (xr_row_reg),
      .xr_poison   (xr_poison_reg),
      .ram_row     (ax_old_data[0+:RFA_GRAN_W]),
      .ram_poison  (ax_old_poison[0]),
      .old_lo      (s8_old_lo),
      .old_hi      (s8_old_hi),
      .poison      (s8_poison0),
      .hit_s9      (s8_hit1),
      .hit_s9_slot (s8_m1_s1),
      .hit_any     (s8_hit0)
  );

  wire s8_rewrite0 = !s8_hit0 && ax_old_poison[0];

  // Granule 1 is driven by the CAS128 block
  wire s8_poison1;
  wire s8_rewrite1;
  wire s8_noop = ax_opnd_dbe || s8_poison0 || s8_poison1;

  // S8 LOW LANE
  wire [HALF_W:0] s8_sum_lo = {1'b0, s8_old_lo} + {1'b0, s8_a_lo};
  reg [HALF_W-1:0] s8_calc_lo;

  always @(*) begin
    case (ax_opc)
      RFA_OP_ADD:    s8_calc_lo = s8_sum_lo[HALF_W-1:0];
      RFA_OP_AND:    s8_calc_lo = s8_old_lo & s8_a_lo;
      RFA_OP_OR:     s8_calc_lo = s8_old_lo | s8_a_lo;
      RFA_OP_XOR:    s8_calc_lo = s8_old_lo ^ s8_a_lo;
      RFA_OP_SMIN:   s8_calc_lo = s8_a_lo;
      RFA_OP_SMAX:   s8_calc_lo = s8_a_lo;
      RFA_OP_UMIN:   s8_calc_lo = s8_a_lo;
      RFA_OP_UMAX:   s8_calc_lo = s8_a_lo;
      RFA_OP_SWAP:   s8_calc_lo = s8_a_lo;
      RFA_OP_CAS:    s8_calc_lo = s8_b_lo;
      RFA_OP_CAS128: s8_calc_lo = s8_b_lo;
      default:       s8_calc_lo = s8_old_lo;
    endcase

    if (!s8_lo_act || s8_noop) begin
      s8_calc_lo = s8_old_lo;
    end
  end

  // The compare flag is reset, because the gate netlist selects the forwarded value with it
  // outside the valid gate, and an unloaded flag reads as X in netlist simulation.
  always @(posedge clk) begin
    if (!rst_n) begin
      s9_valid_reg <= 1'b0;
      s9_cond_reg  <= 1'b0;
    end else begin
      s9_valid_reg <= ax_valid;
      if (ax_valid) begin
        s9_cond_reg <= s8_cond;
      end
    end
  end

  always @(posedge clk) begin
    if (ax_valid) begin
      s9_opc_reg     <= ax_opc;
      s9_size64_reg  <= s8_size64;
      s9_half_reg    <= ax_offset[HALF_SEL];
      s9_lo_act_reg  <= s8_lo_act;
      s9_hi_act_reg  <= s8_hi_act;
      s9_minmax_reg  <= s8_minmax;
      s9_nowrite_reg <= s8_nowrite;
      s9_fadd_reg    <= s8_fadd;
      s9_cas128_reg  <= s8_cas128;
      s9_noop_reg    <= s8_noop;
      s9_gran_reg    <= ax_gran;
      s9_tag_reg     <= ax_tag;
      s9_a_hi_reg    <= s8_a_hi;
      s9_b_hi_reg    <= s8_b_hi;
      s9_old_lo_reg  <= s8_old_lo;
      s9_calc_lo_reg <= s8_calc_lo;
      s9_carry_reg   <= s8_sum_lo[HALF_W] && s8_size64 && (ax_opc == RFA_OP_ADD);
      s9_lo_eq_reg   <= s8_old_lo == s8_a_lo;
      s9_lo_ltu_reg  <= s8_old_lo < s8_a_lo;
      s9_lo_lts_reg  <= $signed(s8_old_lo) < $signed(s8_a_lo);
      s9_old_hi_reg  <= s8_old_hi;
      s9_hi_fwd_reg  <= s8_hit1;
      s9_hi_slot_reg <= s8_m1_s1;
      s9_poison_reg  <= {s8_poison1, s8_poison0};
      s9_rewrite_reg <= {s8_rewrite1, s8_rewrite0};
    end
  end

  // S9 HIGH LANE
  wire [HALF_W-1:0] s9_old_hi = late_hi(s9_hi_fwd_reg, s9_hi_slot_reg, s9_old_hi_reg, xr_hi_pair);
  wire [HALF_W-1:0] s9_sum_hi = s9_old_hi + s9_a_hi_reg + {{(HALF_W - 1) {1'b0}}, s9_carry_reg};
  reg  [HALF_W-1:0] s9_calc_hi;

  always @(*) begin
    case (s9_opc_reg)
      RFA_OP_ADD:    s9_calc_hi = s9_sum_hi;
      RFA_OP_AND:    s9_calc_hi = s9_old_hi & s9_a_hi_reg;
      RFA_OP_OR:     s9_calc_hi = s9_old_hi | s9_a_hi_reg;
      RFA_OP_XOR:    s9_calc_hi = s9_old_hi ^ s9_a_hi_reg;
      RFA_OP_SMIN:   s9_calc_hi = s9_a_hi_reg;
      RFA_OP_SMAX:   s9_calc_hi = s9_a_hi_reg;
      RFA_OP_UMIN:   s9_calc_hi = s9_a_hi_reg;
      RFA_OP_UMAX:   s9_calc_hi = s9_a_hi_reg;
      RFA_OP_SWAP:   s9_calc_hi = s9_a_hi_reg;
      RFA_OP_CAS:    s9_calc_hi = s9_b_hi_reg;
      RFA_OP_CAS128: s9_calc_hi = s9_b_hi_reg;
      default:       s9_calc_hi = s9_old_hi;
    endcase

    if (!s9_hi_act_reg || s9_noop_reg) begin
      s9_calc_hi = s9_old_hi;
    end
  end

  // S9 COMPARE
  wire s9_hi_eq = s9_old_hi == s9_a_hi_reg;
  wire s9_hi_ltu = s9_old_hi < s9_a_hi_reg;
  wire s9_hi_lts = $signed(s9_old_hi) < $signed(s9_a_hi_reg);
  wire s9_signed = (s9_opc_reg == RFA_OP_SMIN) || (s9_opc_reg == RFA_OP_SMAX);
  wire s9_take_max = (s9_opc_reg == RFA_OP_SMAX) || (s9_opc_reg == RFA_OP_UMAX);
  wire s9_eq1;  // granule 1 halves of CAS128, from the CAS128 block
  wire s9_eq_all = (!s9_lo_act_reg || s9_lo_eq_reg) && (!s9_hi_act_reg || s9_hi_eq) && s9_eq1;
  wire s9_cas_fail = s9_cond_reg && !s9_eq_all;

  wire s9_hi_lt = s9_signed ? s9_hi_lts : s9_hi_ltu;
  wire s9_lo_lt = s9_signed ? s9_lo_lts_reg : s9_lo_ltu_reg;
  wire s9_lo_decides = s9_lo_act_reg && s9_hi_eq && s9_lo_ltu_reg;
  wire s9_old_lt = s9_hi_act_reg ? (s9_hi_lt || s9_lo_decides) : s9_lo_lt;
  wire s9_take_operand = s9_take_max ? s9_old_lt : !s9_old_lt;
  wire s9_keep = s9_cas_fail || (s9_minmax_reg && !s9_take_operand);

  // The forwarded low half ignores the minimum and maximum select, because the tracker
  // never issues a same-granule operation one cycle behind those.
  assign s9_fwd_lo0 = s9_cas_fail ? s9_old_lo_reg : s9_calc_lo_reg;

  wire [HALF_W-1:0] s9_new_lo0 = s9_keep ? s9_old_lo_reg : s9_calc_lo_reg;
  wire [HALF_W-1:0] s9_new_hi0 = s9_keep ? s9_old_hi : s9_calc_hi;

  // Granule 1 result, from the CAS128 block
  wire [RFA_GRAN_W-1:0] s9_old_row1;
  wire [RFA_GRAN_W-1:0] s9_new_row1;

  // S9 STATUS AND VALUE
  wire [RFA_STATUS_W-1:0] s9_status = s9_noop_reg ? RFA_ST_POISONED
                      : (s9_cas_fail ? RFA_ST_CMP_FAIL : RFA_ST_OK);
  wire s9_ok = !s9_noop_reg && !s9_cas_fail;
  wire [NUM_OP_GRAN-1:0] s9_wr_en = {s9_cas128 && s9_ok, s9_ok && !s9_nowrite_reg} | s9_rewrite_reg;
  reg [RFA_VALUE_W-1:0] s9_value;

  always @(*) begin
    if (s9_noop_reg) begin
      s9_value = {RFA_VALUE_W{1'b0}};
    end else if (s9_cas128) begin
      s9_value = {s9_old_row1, s9_old_hi, s9_old_lo_reg};
    end else if (s9_size64_reg) begin
      s9_value = {{(RFA_VALUE_W - RFA_GRAN_W) {1'b0}}, s9_old_hi, s9_old_lo_reg};
    end else begin
      s9_value = {{(RFA_VALUE_W - HALF_W) {1'b0}}, s9_half_reg ? s9_old_hi : s9_old_lo_reg};
    end
  end

  wire                  s9_int_done = s9_valid_reg && !s9_fadd_reg;

  // FADD RESULT
  wire                  fp_valid;
  wire [RFA_GRAN_W-1:0] fp_sum;
  wire [ FP_META_W-1:0] fp_meta;

  wire [ GRAN_ID_W-1:0] fp_gran = fp_meta[FP_META_W-1-:GRAN_ID_W];
  wire [     TAG_W-1:0] fp_tag = fp_meta[FP_META_W-1-GRAN_ID_W-:TAG_W];
  wire [RFA_GRAN_W-1:0] fp_old = fp_meta[FP_FLAGS_W+:RFA_GRAN_W];
  wire                  fp_poison = fp_meta[F_POISON];
  wire                  fp_rewrite = fp_meta[F_REWRITE];
  wire                  fp_noop = fp_meta[F_NOOP];
  wire                  fp_double = fp_meta[F_DOUBLE];
  wire                  fp_half = fp_meta[F_HALF];

  reg  [RFA_GRAN_W-1:0] fp_row;

  always @(*) begin
    if (fp_noop) begin
      fp_row = fp_old;
    end else if (fp_double) begin
      fp_row = fp_sum;
    end else if (fp_half) begin
      fp_row = {fp_sum[0+:HALF_W], fp_old[0+:HALF_W]};
    end else begin
      fp_row = {fp_old[HALF_W+:HALF_W], fp_sum[0+:HALF_W]};
    end
  end

  // COMPLETION REGISTER (S10)
  // An FADD answers with its old value, which S9 has as for any other operation, so it
  // completes here two cycles ahead of its write.
  always @(posedge clk) begin
    if (!rst_n) begin
      xc_valid_reg <= 1'b0;
    end else begin
      xc_valid_reg <= s9_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s9_valid_reg) begin
      xc_status_reg <= s9_status;
      xc_value_reg  <= s9_value;
      xc_tag_reg    <= s9_tag_reg;
    end
  end

  assign xc_valid  = xc_valid_reg;
  assign xc_status = xc_status_reg;
  assign xc_value  = xc_value_reg;
  assign xc_tag    = xc_tag_reg;

  // WRITE REGISTER (S10 INTEGER, S12 FADD)
  // The tracker's result-slot rule keeps an integer result and an FADD result from
  // meeting here, so the integer result simply takes precedence.
  always @(posedge clk) begin
    if (!rst_n) begin
      xr_valid_reg  <= 1'b0;
      xr_wr_en_reg  <= {NUM_OP_GRAN{1'b0}};
      xr_cas128_reg <= 1'b0;
    end else begin
      xr_valid_reg <= s9_int_done || fp_valid;
      xr_wr_en_reg  <= s9_int_done ? s9_wr_en
                     : fp_valid ? {1'b0, !fp_noop || fp_rewrite} : {NUM_OP_GRAN{1'b0}};
      xr_cas128_reg <= s9_int_done && s9_cas128;
    end
  end

  always @(posedge clk) begin
    if (s9_int_done) begin
      xr_gran_reg   <= s9_gran_reg;
      xr_row_reg    <= {s9_new_row1, s9_new_hi0, s9_new_lo0};
      xr_poison_reg <= s9_poison_reg;
      xr_status_reg <= s9_status;
      xr_tag_reg    <= s9_tag_reg;
    end else if (fp_valid) begin
      xr_gran_reg   <= {{GRAN_ID_W{1'b0}}, fp_gran};
      xr_row_reg    <= {{RFA_GRAN_W{1'b0}}, fp_row};
      xr_poison_reg <= {1'b0, fp_poison};
      xr_status_reg <= fp_noop ? RFA_ST_POISONED : RFA_ST_OK;
      xr_tag_reg    <= fp_tag;
    end
  end

  assign xr_valid      = xr_valid_reg;
  assign xr_gran       = xr_gran_reg;
  assign xr_wr_en      = xr_wr_en_reg;
  assign xr_row        = xr_row_reg;
  assign xr_row_poison = xr_poison_reg;
  assign xr_status     = xr_status_reg;
  assign xr_tag        = xr_tag_reg;

  // CAS128 SECOND GRANULE
  generate
    if (ENABLE_CAS128 != 0) begin : gen_cas128
      wire [HALF_W-1:0] old_lo;
      wire [HALF_W-1:0] old_hi;
      wire              poison;
      wire              hit1;
      wire              m1_s1;
      wire              hit_any;

      rfa_alu_fwd u_fwd1 (
          .gran        (ax_gran[GRAN_ID_W+:GRAN_ID_W]),
          .s9_slot_live(s9_slot_live),
          .s9_gran     (s9_gran_reg),
          .s9_fwd_lo   ({s9_fwd_lo1, s9_fwd_lo0}),
          .s9_poison   (s9_poison_reg),
          .xr_slot_live(xr_slot_live),
          .xr_gran     (xr_gran_reg),
          .xr_row      (xr_row_reg),
          .xr_poison   (xr_poison_reg),
          .ram_row     (ax_old_data[RFA_GRAN_W+:RFA_GRAN_W]),
          .ram_poison  (ax_old_poison[1]),
          .old_lo      (old_lo),
          .old_hi      (old_hi),
          .poison      (poison),
          .hit_s9      (hit1),
          .hit_s9_slot (m1_s1),
          .hit_any     (hit_any)
      );

      assign s8_poison1  = s8_cas128 && poison;
      assign s8_rewrite1 = s8_cas128 && !hit_any && ax_old_poison[1];

      reg [HALF_W-1:0] s9_old_lo1_reg;
      reg [HALF_W-1:0] s9_calc_lo1_reg;
      reg              s9_lo1_eq_reg;
      reg [HALF_W-1:0] s9_old_hi1_reg;
      reg              s9_hi1_fwd_reg;
      reg              s9_hi1_slot_reg;
      reg [HALF_W-1:0] s9_a1_hi_reg;
      reg [HALF_W-1:0] s9_b1_hi_reg;

      always @(posedge clk) begin
        if (ax_valid) begin
          s9_old_lo1_reg  <= old_lo;
          s9_calc_lo1_reg <= s8_noop ? old_lo : ax_opnd[SWAP128_LSB+RFA_GRAN_W+:HALF_W];
          s9_lo1_eq_reg   <= old_lo == ax_opnd[CMP_LSB+RFA_GRAN_W+:HALF_W];
          s9_old_hi1_reg  <= old_hi;
          s9_hi1_fwd_reg  <= hit1;
          s9_hi1_slot_reg <= m1_s1;
          s9_a1_hi_reg    <= ax_opnd[CMP_LSB+RFA_GRAN_W+HALF_W+:HALF_W];
          s9_b1_hi_reg    <= ax_opnd[SWAP128_LSB+RFA_GRAN_W+HALF_W+:HALF_W];
        end
      end

      wire [HALF_W-1:0] old_hi1 = late_hi(
          s9_hi1_fwd_reg, s9_hi1_slot_reg, s9_old_hi1_reg, xr_hi_pair
      );

      // A poisoned CAS128 never compares equal, so the swap value is never taken.
      assign s9_eq1 = !s9_cas128 || (s9_lo1_eq_reg && (old_hi1 == s9_a1_hi_reg));
      assign s9_fwd_lo1 = s9_cas_fail ? s9_old_lo1_reg : s9_calc_lo1_reg;
      assign s9_old_row1 = {old_hi1, s9_old_lo1_reg};
      assign s9_new_row1 = (s9_keep || s9_noop_reg) ? {old_hi1, s9_old_lo1_reg}
                                                     : {s9_b1_hi_reg, s9_calc_lo1_reg};
    end else begin : gen_no_cas128
      wire unused_cas128_inputs = &{
        1'b0,
        ax_old_data[ROW_PAIR_W-1:RFA_GRAN_W],
        ax_old_poison[1],
        ax_opnd[`RFA_OPND_W-1:SWAP128_LSB+RFA_GRAN_W]
      };

      assign s8_poison1  = 1'b0;
      assign s8_rewrite1 = 1'b0;
      assign s9_eq1      = 1'b1;
      assign s9_fwd_lo1  = HALF_ZERO;
      assign s9_old_row1 = {RFA_GRAN_W{1'b0}};
      assign s9_new_row1 = {RFA_GRAN_W{1'b0}};
    end
  endgenerate

  // FADD STAGES S9 TO S11
  generate
    if (ENABLE_FP != 0) begin : gen_fp
      reg [HALF_W-1:0] s9_a_lo_reg;  // binary64 addend low half or binary32 addend

      always @(posedge clk) begin
        if (ax_valid) begin
          s9_a_lo_reg <= s8_a_lo;
        end
      end

      wire [RFA_GRAN_W-1:0] old_row = {s9_old_hi, s9_old_lo_reg};
      wire [RFA_GRAN_W-1:0] fp_x = s9_size64_reg ? old_row
                                 : {{HALF_W{1'b0}}, s9_half_reg ? s9_old_hi : s9_old_lo_reg};
      wire [RFA_GRAN_W-1:0] fp_y = s9_size64_reg ? {s9_a_hi_reg, s9_a_lo_reg}
                                 : {{HALF_W{1'b0}}, s9_a_lo_reg};
      wire [FP_META_W-1:0] meta = {
        s9_gran_reg[GRAN_ID_W-1:0],
        s9_tag_reg,
        old_row,
        s9_poison_reg[0],
        s9_rewrite_reg[0],
        s9_noop_reg,
        s9_size64_reg,
        s9_half_reg
      };

      rfa_alu_fadd #(
          .META_W(FP_META_W)
      ) u_fadd (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (s9_valid_reg && s9_fadd_reg),
          .in_double(s9_size64_reg),
          .in_x     (fp_x),
          .in_y     (fp_y),
          .in_meta  (meta),
          .out_valid(fp_valid),
          .out_sum  (fp_sum),
          .out_meta (fp_meta)
      );
    end else begin : gen_no_fp
      assign fp_valid = 1'b0;
      assign fp_sum   = {RFA_GRAN_W{1'b0}};
      assign fp_meta  = {FP_META_W{1'b0}};
    end
  endgenerate

  wire unused_ok = &{1'b0, ax_offset[OP_OFFSET_W-1:HALF_SEL+1], ax_offset[HALF_SEL-1:0]};

endmodule
