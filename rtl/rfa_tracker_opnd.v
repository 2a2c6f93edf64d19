// Tracker operand RAM with SECDED, written in I2 and delivered in S7.
`include "rfa_widths.vh"

module rfa_tracker_opnd #(
    parameter integer NUM_ENTRY = `RFA_NUM_TRK,
    parameter integer ENTRY_W   = $clog2(NUM_ENTRY)
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         wr_en,
    input  wire [          ENTRY_W-1:0] wr_entry,
    input  wire [      `RFA_OPND_W-1:0] wr_opnd,
    input  wire                         rd_en,
    input  wire [          ENTRY_W-1:0] rd_entry,
    output reg                          op_valid,
    output reg  [      `RFA_OPND_W-1:0] op_opnd,
    output reg                          op_dbe,
    output reg                          op_ce,
    output reg                          op_ue,
    output reg  [`RFA_OPND_CHECK_W-1:0] op_syndrome,
    output reg  [          ENTRY_W-1:0] op_row
);

  `include "rfa_defs.vh"

  localparam integer WORD_W = RFA_OPND_W + RFA_OPND_CHECK_W;

  // ENCODE AND WRITE
  wire [RFA_OPND_CHECK_W-1:0] wr_check;

  rfa_secded_enc #(
      .DATA_W (RFA_OPND_W),
      .CHECK_W(RFA_OPND_CHECK_W)
  ) u_enc (
      .data (wr_opnd),
      .check(wr_check)
  );

  wire [WORD_W-1:0] rd_word;

  rfa_ram_1r1w #(
      .DEPTH(NUM_ENTRY),
      .WIDTH(WORD_W)
  ) u_opnd_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_entry),
      .wr_data({wr_check, wr_opnd}),
      .rd_en  (rd_en),
      .rd_addr(rd_entry),
      .rd_data(rd_word)
  );

  // READ PIPELINE
  reg               s5_valid_reg;
  reg               s6_valid_reg;
  reg [ENTRY_W-1:0] s5_row_reg;
  reg [ENTRY_W-1:0] s6_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_reg <= 1'b0;
      s6_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= rd_en;
      s6_valid_reg <= s5_valid_reg;
    end
    s5_row_reg <= rd_entry;
    s6_row_reg <= s5_row_reg;
  end

  // CORRECT
  wire [      RFA_OPND_W-1:0] fixed_opnd;
  wire [RFA_OPND_CHECK_W-1:0] syndrome;
  wire                        single_err;
  wire                        double_err;

  rfa_secded_dec #(
      .DATA_W (RFA_OPND_W),
      .CHECK_W(RFA_OPND_CHECK_W)
  ) u_dec (
      .data_in   (rd_word[RFA_OPND_W-1:0]),
      .check_in  (rd_word[WORD_W-1:RFA_OPND_W]),
      .data_out  (fixed_opnd),
      .syndrome  (syndrome),
      .single_err(single_err),
      .double_err(double_err)
  );

  // S7 REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
      op_dbe   <= 1'b0;
      op_ce    <= 1'b0;
      op_ue    <= 1'b0;
    end else begin
      op_valid <= s6_valid_reg;
      op_dbe   <= s6_valid_reg && double_err;
      op_ce    <= s6_valid_reg && single_err;
      op_ue    <= s6_valid_reg && double_err;
    end
    op_opnd     <= fixed_opnd;
    op_syndrome <= syndrome;
    op_row      <= s6_row_reg;
  end

endmodule
