// Assertions for rfa_alu.
`include "rfa_widths.vh"
module rfa_alu_sva #(
    parameter integer ENABLE_FP = 1,
    parameter integer ENABLE_CAS128 = 1,
    parameter integer NUM_OP_GRAN = 2,
    parameter integer GRAN_ID_W = 11,
    parameter integer OP_OFFSET_W = 4
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               ax_valid,
    input wire [             `RFA_OPC_W-1:0] ax_opc,
    input wire [            `RFA_SIZE_W-1:0] ax_size,
    input wire [            OP_OFFSET_W-1:0] ax_offset,
    input wire [  NUM_OP_GRAN*GRAN_ID_W-1:0] ax_gran,
    input wire                               xr_valid,
    input wire [            NUM_OP_GRAN-1:0] xr_wr_en,
    input wire [NUM_OP_GRAN*`RFA_GRAN_W-1:0] xr_row,
    input wire [            NUM_OP_GRAN-1:0] xr_row_poison,
    input wire [          `RFA_STATUS_W-1:0] xr_status,
    input wire                               xc_valid,
    input wire [          `RFA_STATUS_W-1:0] xc_status,
    input wire [           `RFA_VALUE_W-1:0] xc_value,
    input wire                               s9_int_done,
    input wire                               s9_valid_reg,
    input wire                               s9_hi_fwd_reg,
    input wire                               s9_hi_slot_reg,
    input wire [              GRAN_ID_W-1:0] s9_gran0,
    input wire [  NUM_OP_GRAN*GRAN_ID_W-1:0] xr_gran_reg,
    input wire                               fp_valid
);

  `include "rfa_defs.vh"

  localparam integer HIST = 4;  // operations followed behind the one in S8
  localparam integer GAP = 3;  // issue distances the spacing rules cover
  localparam integer HALF_W = RFA_GRAN_W / 2;
  localparam integer HALF_SEL = $clog2(HALF_W / 8);
  localparam integer ROW_PAIR_W = NUM_OP_GRAN * RFA_GRAN_W;
  localparam integer ALIGN_32_W = 2;
  localparam integer ALIGN_64_W = 3;

  // INPUT DECODE
  wire ax_fadd = ax_valid && (ax_opc == RFA_OP_FADD);
  wire ax_cas128 = ax_valid && (ax_opc == RFA_OP_CAS128);
  wire ax_minmax = ax_valid && ((ax_opc == RFA_OP_SMIN) || (ax_opc == RFA_OP_SMAX)
                             || (ax_opc == RFA_OP_UMIN) || (ax_opc == RFA_OP_UMAX));
  wire ax_int_op = ax_valid && (ax_opc <= RFA_OP_LOAD || ax_opc == RFA_OP_MON_ARM);
  wire ax_second = ax_cas128;

  // Granule ids of the operation k cycles back, second id only for CAS128
  reg [GRAN_ID_W-1:0] hist_gran0[1:HIST];
  reg [GRAN_ID_W-1:0] hist_gran1[1:HIST];
  reg hist_second[1:HIST];
  reg hist_fadd[1:HIST];
  reg hist_minmax[1:HIST];
  reg hist_int[1:HIST];
  reg hist_size64[1:HIST];
  reg hist_half[1:HIST];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= HIST; k++) begin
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
      for (int k = 2; k <= HIST; k++) begin
        hist_fadd[k]   <= hist_fadd[k-1];
        hist_minmax[k] <= hist_minmax[k-1];
        hist_int[k]    <= hist_int[k-1];
        hist_second[k] <= hist_second[k-1];
      end
    end
  end

  always @(posedge clk) begin
    hist_gran0[1]  <= ax_gran[0+:GRAN_ID_W];
    hist_gran1[1]  <= ax_gran[GRAN_ID_W+:GRAN_ID_W];
    hist_size64[1] <= ax_size == RFA_SIZE_64;
    hist_half[1]   <= ax_offset[HALF_SEL];
    for (int k = 2; k <= HIST; k++) begin
      hist_gran0[k]  <= hist_gran0[k-1];
      hist_gran1[k]  <= hist_gran1[k-1];
      hist_size64[k] <= hist_size64[k-1];
      hist_half[k]   <= hist_half[k-1];
    end
  end

  function automatic logic same_gran(input logic [GRAN_ID_W-1:0] older0,
                                     input logic [GRAN_ID_W-1:0] older1, input logic older_second,
                                     input logic [GRAN_ID_W-1:0] young0,
                                     input logic [GRAN_ID_W-1:0] young1, input logic young_second);
    same_gran = (older0 == young0) || (older_second && (older1 == young0))
             || (young_second && ((older0 == young1) || (older_second && (older1 == young1))));
  endfunction

  logic [GAP:1] gran_behind;  // ax shares a granule with the operation k cycles back

  always_comb begin
    for (int k = 1; k <= GAP; k++) begin
      gran_behind[k] = same_gran(
        hist_gran0[k],
        hist_gran1[k],
        hist_second[k],
        ax_gran[0+:GRAN_ID_W],
        ax_gran[GRAN_ID_W+:GRAN_ID_W],
        ax_second
      );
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
      ax_valid |-> (ax_size == RFA_SIZE_32 ? ax_offset[ALIGN_32_W-1:0] == '0
                  : ax_size == RFA_SIZE_64 ? ax_offset[ALIGN_64_W-1:0] == '0 : ax_offset == '0));

  a_cas128_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_cas128 |-> !ax_gran[0]
          && (ax_gran[GRAN_ID_W+:GRAN_ID_W] == {ax_gran[GRAN_ID_W-1:1], 1'b1}));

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
          xr_valid && ((s9_hi_slot_reg ? xr_gran_reg[GRAN_ID_W+:GRAN_ID_W] : xr_gran_reg[0+:GRAN_ID_W])
                       == s9_gran0));

  // RESULTS
  a_status_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      xr_valid |-> xr_status == RFA_ST_OK || xr_status == RFA_ST_CMP_FAIL
                || xr_status == RFA_ST_POISONED);

  a_write_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) xr_wr_en != '0 |-> xr_valid);

  a_failed_write_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n)
      xr_valid && xr_status != RFA_ST_OK |-> (xr_wr_en & ~xr_row_poison) == '0);

  a_poison_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
      xr_valid && xr_row_poison != '0 |-> xr_status == RFA_ST_POISONED);

  a_completion_status_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      xc_valid |-> xc_status == RFA_ST_OK || xc_status == RFA_ST_CMP_FAIL
                || xc_status == RFA_ST_POISONED);

  a_poisoned_value_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      xc_valid && xc_status == RFA_ST_POISONED |-> xc_value == '0);

  // COMPLETION AND WRITE TIMES
  // Every operation completes two cycles after S8. An FADD writes two cycles after that.
  a_completion_two_after :
  assert property (@(posedge clk) disable iff (!rst_n) xc_valid == (hist_int[2] || hist_fadd[2]));

  a_write_two_after_fadd_completion :
  assert property (@(posedge clk) disable iff (!rst_n) xr_valid == (hist_int[2] || hist_fadd[4]));

  // FORWARDING
  // Every write leaves through xr in program order per granule, and every operation
  // completes after the writes of all earlier operations on its granule. The old value it
  // reports must be the row of the latest earlier write on its granule whenever that write
  // left at most four cycles earlier.
  reg                   out_valid                                               [1:HIST];
  reg  [ GRAN_ID_W-1:0] out_gran0                                               [1:HIST];
  reg  [ GRAN_ID_W-1:0] out_gran1                                               [1:HIST];
  reg                   out_second                                              [1:HIST];
  reg  [ROW_PAIR_W-1:0] out_row                                                 [1:HIST];

  // The operation now writing on xr, from its S8 entry two (integer) or four (FADD) cycles
  // back, and the one now completing on xc, from two cycles back
  wire                  write_int = hist_int[2];
  wire [ GRAN_ID_W-1:0] write_gran0 = write_int ? hist_gran0[2] : hist_gran0[4];
  wire [ GRAN_ID_W-1:0] write_gran1 = write_int ? hist_gran1[2] : hist_gran1[4];
  wire                  write_second = write_int && hist_second[2];
  wire [ GRAN_ID_W-1:0] now_gran0 = hist_gran0[2];
  wire [ GRAN_ID_W-1:0] now_gran1 = hist_gran1[2];
  wire                  now_second = hist_second[2];
  wire                  now_size64 = hist_size64[2];
  wire                  now_half = hist_half[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= HIST; k++) begin
        out_valid[k] <= 1'b0;
      end
    end else begin
      out_valid[1] <= xr_valid;
      for (int k = 2; k <= HIST; k++) begin
        out_valid[k] <= out_valid[k-1];
      end
    end
  end

  always @(posedge clk) begin
    out_gran0[1]  <= write_gran0;
    out_gran1[1]  <= write_gran1;
    out_second[1] <= write_second;
    out_row[1]    <= xr_row;
    for (int k = 2; k <= HIST; k++) begin
      out_gran0[k]  <= out_gran0[k-1];
      out_gran1[k]  <= out_gran1[k-1];
      out_second[k] <= out_second[k-1];
      out_row[k]    <= out_row[k-1];
    end
  end

  logic [NUM_OP_GRAN-1:0] fwd_found;
  logic [RFA_GRAN_W-1:0] fwd_row[NUM_OP_GRAN];

  always_comb begin
    fwd_found  = '0;
    fwd_row[0] = '0;
    fwd_row[1] = '0;
    for (int k = HIST; k >= 1; k--) begin
      if (out_valid[k]) begin
        if (out_gran0[k] == now_gran0) begin
          fwd_found[0] = 1'b1;
          fwd_row[0]   = out_row[k][0+:RFA_GRAN_W];
        end
        if (out_second[k] && out_gran1[k] == now_gran0) begin
          fwd_found[0] = 1'b1;
          fwd_row[0]   = out_row[k][RFA_GRAN_W+:RFA_GRAN_W];
        end
        if (now_second && out_gran0[k] == now_gran1) begin
          fwd_found[1] = 1'b1;
          fwd_row[1]   = out_row[k][0+:RFA_GRAN_W];
        end
        if (now_second && out_second[k] && out_gran1[k] == now_gran1) begin
          fwd_found[1] = 1'b1;
          fwd_row[1]   = out_row[k][RFA_GRAN_W+:RFA_GRAN_W];
        end
      end
    end
  end

  wire check_now = xc_valid && (xc_status == RFA_ST_OK || xc_status == RFA_ST_CMP_FAIL);
  wire [RFA_GRAN_W-1:0] expect_half = {
    {HALF_W{1'b0}}, now_half ? fwd_row[0][HALF_W+:HALF_W] : fwd_row[0][0+:HALF_W]
  };

  a_forward_granule0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_now && fwd_found[0] |->
          xc_value[0+:RFA_GRAN_W] == ((now_size64 || now_second) ? fwd_row[0] : expect_half));

  a_forward_granule1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_now && now_second && fwd_found[1] |-> xc_value[RFA_GRAN_W+:RFA_GRAN_W] == fwd_row[1]);

  // CORNERS
  c_one_behind :
  cover property (@(posedge clk) disable iff (!rst_n) ax_valid && hist_int[1] && gran_behind[1]);

  c_two_behind :
  cover property (@(posedge clk) disable iff (!rst_n) ax_valid && hist_int[2] && gran_behind[2]);

  c_four_behind_fadd :
  cover property (@(posedge clk) disable iff (!rst_n) ax_valid && hist_fadd[4] && same_gran(
      hist_gran0[4],
      hist_gran1[4],
      1'b0,
      ax_gran[0+:GRAN_ID_W],
      ax_gran[GRAN_ID_W+:GRAN_ID_W],
      ax_second
  ));

  c_cmp_fail :
  cover property (@(posedge clk) disable iff (!rst_n) xr_valid && xr_status == RFA_ST_CMP_FAIL);

  c_poison_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n)
      xr_valid && xr_status == RFA_ST_POISONED && xr_wr_en != '0);

endmodule

bind rfa_alu rfa_alu_sva #(
    .ENABLE_FP    (ENABLE_FP),
    .ENABLE_CAS128(ENABLE_CAS128),
    .NUM_OP_GRAN  (NUM_OP_GRAN),
    .GRAN_ID_W    (GRAN_ID_W),
    .OP_OFFSET_W  (OP_OFFSET_W)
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
    .xc_valid      (xc_valid),
    .xc_status     (xc_status),
    .xc_value      (xc_value),
    .s9_int_done   (s9_int_done),
    .s9_valid_reg  (s9_valid_reg),
    .s9_hi_fwd_reg (s9_hi_fwd_reg),
    .s9_hi_slot_reg(s9_hi_slot_reg),
    .s9_gran0      (s9_gran_reg[0+:GRAN_ID_W]),
    .xr_gran_reg   (xr_gran_reg),
    .fp_valid      (fp_valid)
);
