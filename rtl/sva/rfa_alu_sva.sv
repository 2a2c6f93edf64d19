// Assertions for rfa_alu.
module rfa_alu_sva #(
    parameter integer ENABLE_FP = 1,
    parameter integer ENABLE_CAS128 = 1
) (
    input wire         clk,
    input wire         rst_n,
    input wire         ax_valid,
    input wire [  4:0] ax_opc,
    input wire [  1:0] ax_size,
    input wire [  3:0] ax_offset,
    input wire [ 21:0] ax_gran,
    input wire         xr_valid,
    input wire [  1:0] xr_wr_en,
    input wire [127:0] xr_row,
    input wire [  1:0] xr_row_poison,
    input wire [  2:0] xr_status,
    input wire [127:0] xr_value,
    input wire         s9_int_done,
    input wire         s9_valid_reg,
    input wire         s9_hi_fwd_reg,
    input wire         s9_hi_slot_reg,
    input wire [ 10:0] s9_gran0,
    input wire [ 21:0] xr_gran_reg,
    input wire         fp_valid
);

  `include "rfa_defs.vh"

  // INPUT DECODE
  wire ax_fadd = ax_valid && (ax_opc == RFA_OP_FADD);
  wire ax_cas128 = ax_valid && (ax_opc == RFA_OP_CAS128);
  wire ax_minmax = ax_valid && ((ax_opc == RFA_OP_SMIN) || (ax_opc == RFA_OP_SMAX)
                             || (ax_opc == RFA_OP_UMIN) || (ax_opc == RFA_OP_UMAX));
  wire ax_int_op = ax_valid && (ax_opc <= RFA_OP_LOAD || ax_opc == RFA_OP_MON_ARM);
  wire ax_second = ax_cas128;

  // Granule ids of the operation k cycles back, second id only for CAS128
  reg [10:0] hist_gran0[1:4];
  reg [10:0] hist_gran1[1:4];
  reg hist_second[1:4];
  reg hist_fadd[1:4];
  reg hist_minmax[1:4];
  reg hist_int[1:4];
  reg hist_size64[1:4];
  reg hist_half[1:4];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= 4; k++) begin
        hist_fadd[k]   <= 1'b0;
        hist_minmax[k] <= 1'b0;
        hist_int[k]    <= 1'b0;
        hist_second[k] <= 1'b0;
      end
    end else begin
      hist_fadd[1]   <= ax_fadd;
      hist_minmax[1] <= ax_minmax;
      hist_int[1]    <= ax_int_op || ax_cas128;
      hist_second[1] <= ax_second;
      for (int k = 2; k <= 4; k++) begin
        hist_fadd[k]   <= hist_fadd[k-1];
        hist_minmax[k] <= hist_minmax[k-1];
        hist_int[k]    <= hist_int[k-1];
        hist_second[k] <= hist_second[k-1];
      end
    end
  end

  always @(posedge clk) begin
    hist_gran0[1]  <= ax_gran[10:0];
    hist_gran1[1]  <= ax_gran[21:11];
    hist_size64[1] <= ax_size == RFA_SIZE_64;
    hist_half[1]   <= ax_offset[2];
    for (int k = 2; k <= 4; k++) begin
      hist_gran0[k]  <= hist_gran0[k-1];
      hist_gran1[k]  <= hist_gran1[k-1];
      hist_size64[k] <= hist_size64[k-1];
      hist_half[k]   <= hist_half[k-1];
    end
  end

  function automatic logic same_gran(input logic [10:0] older0, input logic [10:0] older1,
                                     input logic older_second, input logic [10:0] young0,
                                     input logic [10:0] young1, input logic young_second);
    same_gran = (older0 == young0) || (older_second && (older1 == young0))
             || (young_second && ((older0 == young1) || (older_second && (older1 == young1))));
  endfunction

  logic [3:1] gran_behind;  // ax shares a granule with the operation k cycles back

  always_comb begin
    for (int k = 1; k <= 3; k++) begin
      gran_behind[k] = same_gran(hist_gran0[k], hist_gran1[k], hist_second[k], ax_gran[10:0],
                                 ax_gran[21:11], ax_second);
    end
  end

  // OPERATIONS ACCEPTED
  a_opc_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_valid |-> ax_int_op || (ENABLE_FP != 0 && ax_fadd) || (ENABLE_CAS128 != 0 && ax_cas128));

  a_size_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_valid |-> (ax_cas128 ? ax_size == RFA_SIZE_128
                              : (ax_size == RFA_SIZE_32 || ax_size == RFA_SIZE_64)));

  a_align :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_valid |-> (ax_size == RFA_SIZE_32 ? ax_offset[1:0] == 2'b00
                  : ax_size == RFA_SIZE_64 ? ax_offset[2:0] == 3'b000 : ax_offset == 4'h0));

  a_cas128_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_cas128 |-> !ax_gran[0] && (ax_gran[21:11] == {ax_gran[10:1], 1'b1}));

  // ISSUE SPACING THE FORWARDING NEEDS
  a_minmax_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_valid && hist_minmax[1] |-> !gran_behind[1]);

  a_fadd_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_valid |-> !(hist_fadd[1] && gran_behind[1]) && !(hist_fadd[2] && gran_behind[2])
                && !(hist_fadd[3] && gran_behind[3]));

  a_result_slot_input :
  assert property (@(posedge clk) disable iff (!rst_n) !(ax_valid && !ax_fadd && hist_fadd[2]));

  a_result_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(s9_int_done && fp_valid));

  // The one-ahead operation must be in the result register when its high half is taken.
  a_high_half_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      s9_valid_reg && s9_hi_fwd_reg |->
          xr_valid && ((s9_hi_slot_reg ? xr_gran_reg[21:11] : xr_gran_reg[10:0])
                       == s9_gran0));

  // RESULTS
  a_status_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      xr_valid |-> xr_status == RFA_ST_OK || xr_status == RFA_ST_CMP_FAIL
                || xr_status == RFA_ST_POISONED);

  a_write_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) xr_wr_en != 2'b00 |-> xr_valid);

  a_failed_write_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n)
      xr_valid && xr_status != RFA_ST_OK |-> (xr_wr_en & ~xr_row_poison) == 2'b00);

  a_poison_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
      xr_valid && xr_row_poison != 2'b00 |-> xr_status == RFA_ST_POISONED);

  a_poisoned_value_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      xr_valid && xr_status == RFA_ST_POISONED |-> xr_value == 128'd0);

  // FORWARDING
  // Every result leaves through xr in program order per granule, so the old value an
  // operation reports must be the row of the latest earlier result on its granule
  // whenever that result left at most four cycles earlier.
  reg          out_valid                                              [1:4];
  reg  [ 10:0] out_gran0                                              [1:4];
  reg  [ 10:0] out_gran1                                              [1:4];
  reg          out_second                                             [1:4];
  reg  [127:0] out_row                                                [1:4];

  // The operation now on xr, taken from its S8 entry two (integer) or four (FADD) cycles back
  wire         now_int = hist_int[2];
  wire [ 10:0] now_gran0 = now_int ? hist_gran0[2] : hist_gran0[4];
  wire [ 10:0] now_gran1 = now_int ? hist_gran1[2] : hist_gran1[4];
  wire         now_second = now_int && hist_second[2];
  wire         now_size64 = now_int ? hist_size64[2] : hist_size64[4];
  wire         now_half = now_int ? hist_half[2] : hist_half[4];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= 4; k++) begin
        out_valid[k] <= 1'b0;
      end
    end else begin
      out_valid[1] <= xr_valid;
      for (int k = 2; k <= 4; k++) begin
        out_valid[k] <= out_valid[k-1];
      end
    end
  end

  always @(posedge clk) begin
    out_gran0[1]  <= now_gran0;
    out_gran1[1]  <= now_gran1;
    out_second[1] <= now_second;
    out_row[1]    <= xr_row;
    for (int k = 2; k <= 4; k++) begin
      out_gran0[k]  <= out_gran0[k-1];
      out_gran1[k]  <= out_gran1[k-1];
      out_second[k] <= out_second[k-1];
      out_row[k]    <= out_row[k-1];
    end
  end

  logic [1:0] fwd_found;
  logic [63:0] fwd_row[2];

  always_comb begin
    fwd_found  = 2'b00;
    fwd_row[0] = 64'd0;
    fwd_row[1] = 64'd0;
    for (int k = 4; k >= 1; k--) begin
      if (out_valid[k]) begin
        if (out_gran0[k] == now_gran0) begin
          fwd_found[0] = 1'b1;
          fwd_row[0]   = out_row[k][63:0];
        end
        if (out_second[k] && out_gran1[k] == now_gran0) begin
          fwd_found[0] = 1'b1;
          fwd_row[0]   = out_row[k][127:64];
        end
        if (now_second && out_gran0[k] == now_gran1) begin
          fwd_found[1] = 1'b1;
          fwd_row[1]   = out_row[k][63:0];
        end
        if (now_second && out_second[k] && out_gran1[k] == now_gran1) begin
          fwd_found[1] = 1'b1;
          fwd_row[1]   = out_row[k][127:64];
        end
      end
    end
  end

  wire        check_now = xr_valid && (xr_status == RFA_ST_OK || xr_status == RFA_ST_CMP_FAIL);
  wire [63:0] expect_half = {32'd0, now_half ? fwd_row[0][63:32] : fwd_row[0][31:0]};

  a_forward_granule0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_now && fwd_found[0] |->
          xr_value[63:0] == ((now_size64 || now_second) ? fwd_row[0] : expect_half));

  a_forward_granule1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_now && now_second && fwd_found[1] |-> xr_value[127:64] == fwd_row[1]);

  // CORNERS
  c_one_behind :
  cover property (@(posedge clk) disable iff (!rst_n) ax_valid && hist_int[1] && gran_behind[1]);

  c_two_behind :
  cover property (@(posedge clk) disable iff (!rst_n) ax_valid && hist_int[2] && gran_behind[2]);

  c_four_behind_fadd :
  cover property (@(posedge clk) disable iff (!rst_n) ax_valid && hist_fadd[4] && same_gran(
      hist_gran0[4], hist_gran1[4], 1'b0, ax_gran[10:0], ax_gran[21:11], ax_second
  ));

  c_cmp_fail :
  cover property (@(posedge clk) disable iff (!rst_n) xr_valid && xr_status == RFA_ST_CMP_FAIL);

  c_poison_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n)
      xr_valid && xr_status == RFA_ST_POISONED && xr_wr_en != 2'b00);

endmodule

bind rfa_alu rfa_alu_sva #(
    .ENABLE_FP    (ENABLE_FP),
    .ENABLE_CAS128(ENABLE_CAS128)
) u_rfa_alu_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ax_valid      (ax_valid),
    .ax_opc        (ax_opc),
    .ax_size       (ax_size),
    .ax_offset     (ax_offset),
    .ax_gran       (ax_gran),
    .xr_valid      (xr_valid),
    .xr_wr_en      (xr_wr_en),
    .xr_row        (xr_row),
    .xr_row_poison (xr_row_poison),
    .xr_status     (xr_status),
    .xr_value      (xr_value),
    .s9_int_done   (s9_int_done),
    .s9_valid_reg  (s9_valid_reg),
    .s9_hi_fwd_reg (s9_hi_fwd_reg),
    .s9_hi_slot_reg(s9_hi_slot_reg),
    .s9_gran0      (s9_gran_reg[10:0]),
    .xr_gran_reg   (xr_gran_reg),
    .fp_valid      (fp_valid)
);
