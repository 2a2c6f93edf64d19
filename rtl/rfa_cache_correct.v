// Correction, forwarding and error report of the cache data pipeline in S7.
`include "rfa_widths.vh"

module rfa_cache_correct #(
    parameter integer INDEX_W = `RFA_SET_W + `RFA_WAY_W,
    parameter integer GRAN_ID_W = INDEX_W + `RFA_BANK_W,
    parameter integer VALUE_OFFSET_W = $clog2(`RFA_VALUE_W / 8),
    parameter integer PASS_TAG_W = 40,
    parameter integer ID_W = 1 + `RFA_POOL_W + `RFA_SEQ_W + `RFA_RID_W + `RFA_TRK_W
) (
    input wire clk,
    input wire rst_n,

    // ATOMIC IN S7
    input wire                      a7_valid,
    input wire [       INDEX_W-1:0] a7_index,
    input wire [   `RFA_BANK_W-1:0] a7_bank,
    input wire                      a7_two,
    input wire [    `RFA_OPC_W-1:0] a7_opc,
    input wire [   `RFA_SIZE_W-1:0] a7_size,
    input wire [VALUE_OFFSET_W-1:0] a7_offset,
    input wire [          ID_W-1:0] a7_id,
    input wire [ `RFA_NUM_BANK-1:0] atomic_read,

    // PSEUDO-OPERATION IN S7
    input wire [`RFA_NUM_BANK-1:0] pseudo_read,
    input wire [      INDEX_W-1:0] pseudo_index,

    // BANK READ DATA
    input wire [      `RFA_NUM_BANK*`RFA_ROW_W-1:0] bank_rdata,
    input wire [ `RFA_NUM_BANK*`RFA_ROW_DATA_W-1:0] dec_row,
    input wire [`RFA_NUM_BANK*`RFA_ROW_CHECK_W-1:0] dec_syndrome,
    input wire [                 `RFA_NUM_BANK-1:0] dec_ce,
    input wire [                 `RFA_NUM_BANK-1:0] dec_ue,

    // OPERANDS
    input wire [`RFA_OPND_W-1:0] op_opnd,
    input wire                   op_dbe,

    // ALU RESULT (S10, S12)
    input wire                     xr_valid,
    input wire                     xr_two,
    input wire [  2*GRAN_ID_W-1:0] xr_gran,
    input wire [2*`RFA_GRAN_W-1:0] xr_row,
    input wire [              1:0] xr_row_poison,
    input wire [              1:0] xr_ue,

    // ALU INPUT (S8)
    output reg                      ax_valid,
    output reg [    `RFA_OPC_W-1:0] ax_opc,
    output reg [   `RFA_SIZE_W-1:0] ax_size,
    output reg [VALUE_OFFSET_W-1:0] ax_offset,
    output reg [   2*GRAN_ID_W-1:0] ax_gran,
    output reg [ 2*`RFA_GRAN_W-1:0] ax_old_data,
    output reg [               1:0] ax_old_poison,
    output reg [   `RFA_OPND_W-1:0] ax_opnd,
    output reg                      ax_opnd_dbe,
    output reg [    PASS_TAG_W-1:0] ax_tag,

    // PSEUDO-OPERATION ROWS
    output reg [`RFA_NUM_BANK*`RFA_ROW_DATA_W-1:0] pseudo_rows,
    output reg [                `RFA_NUM_BANK-1:0] pseudo_poison,
    output reg [                `RFA_NUM_BANK-1:0] pseudo_wmask,

    // SRAM ERRORS
    output reg                        ca_ce,
    output reg                        ca_ue,
    output reg [       `RFA_BANK_W:0] ca_ce_count,
    output reg [       `RFA_BANK_W:0] ca_ue_count,
    output reg [       GRAN_ID_W-1:0] ca_err_row,
    output reg [`RFA_ROW_CHECK_W-1:0] ca_err_syndrome
);

  `include "rfa_defs.vh"

  // SIZES
  localparam integer NUM_BANK = RFA_NUM_BANK;
  localparam integer BANK_W = RFA_BANK_W;
  localparam integer GRAN_W = RFA_GRAN_W;
  localparam integer ROW_DATA_W = RFA_ROW_DATA_W;  // {poison, data}
  localparam integer ROW_W = RFA_ROW_W;  // {check, poison, data}
  localparam integer ROW_CHECK_W = RFA_ROW_CHECK_W;
  localparam integer COUNT_W = BANK_W + 1;
  localparam integer HIT_ROW_W = ROW_DATA_W + 1;  // {hit, poison, data}
  localparam integer GRAN1_LSB = GRAN_ID_W;  // second granule of a CAS128
  localparam integer TAG_FLAG_W = 5;  // {two, corrected, uncorrectable}
  localparam integer TAG_SPARE_W = PASS_TAG_W - ID_W - TAG_FLAG_W;

  localparam [NUM_BANK-1:0] NO_BANK = {NUM_BANK{1'b0}};

  integer                   read_bank;
  integer                   err_bank;

  // WRITE HISTORY
  // Results of the last three cycles, the current one included, for operations three to
  // five cycles older than the one in S7. A read that an FADD write overtook is also
  // replaced here.
  reg                       h1_valid_reg;
  reg                       h1_two_reg;
  reg     [2*GRAN_ID_W-1:0] h1_gran_reg;
  reg     [   2*GRAN_W-1:0] h1_row_reg;
  reg     [            1:0] h1_poison_reg;
  reg                       h2_valid_reg;
  reg                       h2_two_reg;
  reg     [2*GRAN_ID_W-1:0] h2_gran_reg;
  reg     [   2*GRAN_W-1:0] h2_row_reg;
  reg     [            1:0] h2_poison_reg;


  always @(posedge clk) begin
    if (!rst_n) begin
      h1_valid_reg <= 1'b0;
      h2_valid_reg <= 1'b0;
    end else begin
      h1_valid_reg <= xr_valid;
      h2_valid_reg <= h1_valid_reg;
    end
  end

  always @(posedge clk) begin
    h1_two_reg    <= xr_two;
    h1_gran_reg   <= xr_gran;
    h1_row_reg    <= xr_row;
    h1_poison_reg <= xr_row_poison | xr_ue;
    h2_two_reg    <= h1_two_reg;
    h2_gran_reg   <= h1_gran_reg;
    h2_row_reg    <= h1_row_reg;
    h2_poison_reg <= h1_poison_reg;
  end

  // Newest matching row of one granule: {hit, poison, row}
  function automatic [HIT_ROW_W-1:0] history_row;
    input [GRAN_ID_W-1:0] gran;
    input h0_valid;
    input h0_two;
    input [2*GRAN_ID_W-1:0] h0_gran;
    input [2*GRAN_W-1:0] h0_row;
    input [1:0] h0_poison;
    input h1_valid;
    input h1_two;
    input [2*GRAN_ID_W-1:0] h1_gran;
    input [2*GRAN_W-1:0] h1_row;
    input [1:0] h1_poison;
    input h2_valid;
    input h2_two;
    input [2*GRAN_ID_W-1:0] h2_gran;
    input [2*GRAN_W-1:0] h2_row;
    input [1:0] h2_poison;
    begin
      history_row = {HIT_ROW_W{1'b0}};
      if (h2_valid && (h2_gran[GRAN_ID_W-1:0] == gran)) begin
        history_row = {1'b1, h2_poison[0], h2_row[GRAN_W-1:0]};
      end
      if (h2_valid && h2_two && (h2_gran[GRAN1_LSB+:GRAN_ID_W] == gran)) begin
        history_row = {1'b1, h2_poison[1], h2_row[GRAN_W+:GRAN_W]};
      end
      if (h1_valid && (h1_gran[GRAN_ID_W-1:0] == gran)) begin
        history_row = {1'b1, h1_poison[0], h1_row[GRAN_W-1:0]};
      end
      if (h1_valid && h1_two && (h1_gran[GRAN1_LSB+:GRAN_ID_W] == gran)) begin
        history_row = {1'b1, h1_poison[1], h1_row[GRAN_W+:GRAN_W]};
      end
      if (h0_valid && (h0_gran[GRAN_ID_W-1:0] == gran)) begin
        history_row = {1'b1, h0_poison[0], h0_row[GRAN_W-1:0]};
      end
      if (h0_valid && h0_two && (h0_gran[GRAN1_LSB+:GRAN_ID_W] == gran)) begin
        history_row = {1'b1, h0_poison[1], h0_row[GRAN_W+:GRAN_W]};
      end
    end
  endfunction

  // S7: CORRECT, FORWARD, ASSEMBLE
  wire [BANK_W-1:0] a7_bank1 = a7_bank + {{(BANK_W - 1) {1'b0}}, 1'b1};
  wire [GRAN_ID_W-1:0] a7_gran0 = {a7_index, a7_bank};
  wire [GRAN_ID_W-1:0] a7_gran1 = {a7_index, a7_bank1};
  wire [1:0] a7_read = {atomic_read[a7_bank1] && a7_two, atomic_read[a7_bank]};
  wire [ROW_DATA_W-1:0] sram_row0 = dec_row[a7_bank*ROW_DATA_W+:ROW_DATA_W];
  wire [ROW_DATA_W-1:0] sram_row1 = dec_row[a7_bank1*ROW_DATA_W+:ROW_DATA_W];
  wire [1:0] sram_ue = {dec_ue[a7_bank1], dec_ue[a7_bank]};
  wire [1:0] sram_ce = {dec_ce[a7_bank1], dec_ce[a7_bank]};

  wire [HIT_ROW_W-1:0] hist0 = history_row(
      a7_gran0,
      xr_valid,
      xr_two,
      xr_gran,
      xr_row,
      xr_row_poison | xr_ue,
      h1_valid_reg,
      h1_two_reg,
      h1_gran_reg,
      h1_row_reg,
      h1_poison_reg,
      h2_valid_reg,
      h2_two_reg,
      h2_gran_reg,
      h2_row_reg,
      h2_poison_reg
  );
  wire [HIT_ROW_W-1:0] hist1 = history_row(
      a7_gran1,
      xr_valid,
      xr_two,
      xr_gran,
      xr_row,
      xr_row_poison | xr_ue,
      h1_valid_reg,
      h1_two_reg,
      h1_gran_reg,
      h1_row_reg,
      h1_poison_reg,
      h2_valid_reg,
      h2_two_reg,
      h2_gran_reg,
      h2_row_reg,
      h2_poison_reg
  );

  wire [1:0] use_hist = {hist1[HIT_ROW_W-1] && a7_two, hist0[HIT_ROW_W-1]};
  wire [1:0] use_sram = a7_read & ~use_hist;
  wire [1:0] row_corr = use_sram & sram_ce;
  wire [1:0] row_ue = use_sram & sram_ue;

  always @(posedge clk) begin
    if (!rst_n) begin
      ax_valid <= 1'b0;
    end else begin
      ax_valid <= a7_valid;
    end
  end

  always @(posedge clk) begin
    ax_opc <= a7_opc;
    ax_size <= a7_size;
    ax_offset <= a7_offset;
    ax_gran <= {a7_two ? a7_gran1 : {GRAN_ID_W{1'b0}}, a7_gran0};
    ax_old_data[GRAN_W-1:0] <= use_hist[0] ? hist0[GRAN_W-1:0] : sram_row0[GRAN_W-1:0];
    ax_old_data[GRAN_W+:GRAN_W] <= !a7_two ? {GRAN_W{1'b0}}
        : use_hist[1] ? hist1[GRAN_W-1:0] : sram_row1[GRAN_W-1:0];
    ax_old_poison[0] <= use_hist[0] ? hist0[GRAN_W]
        : (use_sram[0] && (sram_row0[GRAN_W] || sram_ue[0]));
    ax_old_poison[1] <= use_hist[1] ? hist1[GRAN_W]
        : (use_sram[1] && (sram_row1[GRAN_W] || sram_ue[1]));
    ax_opnd <= op_opnd;
    ax_opnd_dbe <= op_dbe;
    ax_tag <= {a7_id, a7_two, row_corr, row_ue, {TAG_SPARE_W{1'b0}}};
  end

  // S7 PSEUDO READS
  // A row with a double-bit error keeps its stored data and is marked poisoned. The scrub
  // rewrites it only when the stored poison bit is still clear.
  always @(*) begin
    for (read_bank = 0; read_bank < RFA_NUM_BANK; read_bank = read_bank + 1) begin
      pseudo_poison[read_bank] = dec_row[read_bank*ROW_DATA_W+GRAN_W] || dec_ue[read_bank];
      pseudo_rows[read_bank*ROW_DATA_W+:ROW_DATA_W] = dec_ue[read_bank]
          ? {1'b1, bank_rdata[read_bank*ROW_W+:GRAN_W]} : dec_row[read_bank*ROW_DATA_W+:ROW_DATA_W];
      pseudo_wmask[read_bank] = dec_ce[read_bank]
          || (dec_ue[read_bank] && !bank_rdata[read_bank*ROW_W+GRAN_W]);
    end
  end

  // SRAM ERROR REPORT
  reg [   NUM_BANK-1:0] err_read;
  reg [   NUM_BANK-1:0] err_ce;
  reg [   NUM_BANK-1:0] err_ue;
  reg [    COUNT_W-1:0] ce_count;
  reg [    COUNT_W-1:0] ue_count;
  reg [  GRAN_ID_W-1:0] err_row;
  reg [ROW_CHECK_W-1:0] err_syndrome;
  reg                   err_found_ue;
  always @(*) begin
    err_read = atomic_read | pseudo_read;
    err_ce = err_read & dec_ce;
    err_ue = err_read & dec_ue;
    ce_count = {COUNT_W{1'b0}};
    ue_count = {COUNT_W{1'b0}};
    err_row = {GRAN_ID_W{1'b0}};
    err_syndrome = {ROW_CHECK_W{1'b0}};
    err_found_ue = err_ue != NO_BANK;
    for (err_bank = RFA_NUM_BANK - 1; err_bank >= 0; err_bank = err_bank - 1) begin
      ce_count = ce_count + {{BANK_W{1'b0}}, err_ce[err_bank]};
      ue_count = ue_count + {{BANK_W{1'b0}}, err_ue[err_bank]};
      if (err_found_ue ? err_ue[err_bank] : err_ce[err_bank]) begin
        err_row = {err_bank[BANK_W-1:0], pseudo_read[err_bank] ? pseudo_index : a7_index};
        err_syndrome = dec_syndrome[err_bank*ROW_CHECK_W+:ROW_CHECK_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ca_ce <= 1'b0;
      ca_ue <= 1'b0;
    end else begin
      ca_ce <= err_ce != NO_BANK;
      ca_ue <= err_ue != NO_BANK;
    end
  end

  always @(posedge clk) begin
    ca_ce_count <= ce_count;
    ca_ue_count <= ue_count;
    ca_err_row <= err_row;
    ca_err_syndrome <= err_syndrome;
  end

endmodule
