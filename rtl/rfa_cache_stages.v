// Atomic stage registers of the cache from S5 to S12 and the in-flight way check.
`include "rfa_widths.vh"

module rfa_cache_stages #(
    parameter integer INDEX_W = `RFA_SET_W + `RFA_WAY_W,
    parameter integer VALUE_OFFSET_W = $clog2(`RFA_VALUE_W / 8),
    parameter integer ID_W = 30,  // {mon_arm, pool, seq, rid, entry}
    parameter integer LATE_FIRST = 8,
    parameter integer LATE_LAST = 12
) (
    input wire clk,
    input wire rst_n,

    // ISSUE REGISTER (S4)
    input wire                      is_valid,
    input wire [       INDEX_W-1:0] is_index,
    input wire [   `RFA_BANK_W-1:0] is_bank,
    input wire                      is_two,
    input wire                      is_fp,
    input wire [               1:0] is_skip_read,
    input wire [    `RFA_OPC_W-1:0] is_opc,
    input wire [   `RFA_SIZE_W-1:0] is_size,
    input wire [VALUE_OFFSET_W-1:0] is_offset,
    input wire [          ID_W-1:0] is_id,

    // S5
    output reg                   a5_valid_reg,
    output reg [    INDEX_W-1:0] a5_index_reg,
    output reg [`RFA_BANK_W-1:0] a5_bank_reg,
    output reg                   a5_two_reg,
    output reg [            1:0] a5_skip_reg,

    // S6, READ BY THE BOUND CHECKER
    output reg                   a6_valid_reg,
    output reg [    INDEX_W-1:0] a6_index_reg,
    output reg [`RFA_BANK_W-1:0] a6_bank_reg,
    output reg                   a6_two_reg,

    // S7
    output reg                      a7_valid_reg,
    output reg [       INDEX_W-1:0] a7_index_reg,
    output reg [   `RFA_BANK_W-1:0] a7_bank_reg,
    output reg                      a7_two_reg,
    output reg [    `RFA_OPC_W-1:0] a7_opc_reg,
    output reg [   `RFA_SIZE_W-1:0] a7_size_reg,
    output reg [VALUE_OFFSET_W-1:0] a7_offset_reg,
    output reg [          ID_W-1:0] a7_id_reg,

    // S8 TO S12
    output reg [LATE_LAST:LATE_FIRST] late_valid_reg,
    output reg [LATE_LAST:LATE_FIRST] late_two_reg,

    // ATOMICS ON A WAY
    input  wire [INDEX_W-1:0] rdo_index,
    input  wire [INDEX_W-1:0] scrub_index,
    output wire               rdo_way_atomic,
    output wire               scrub_way_atomic,
    input  wire [INDEX_W-1:0] vic_index,
    output wire               vic_way_atomic
);

  `include "rfa_defs.vh"

  localparam integer LATE_STAGES = LATE_LAST - LATE_FIRST + 1;

  integer stage;

  reg a5_fp_reg;
  reg [RFA_OPC_W-1:0] a5_opc_reg;
  reg [RFA_SIZE_W-1:0] a5_size_reg;
  reg [VALUE_OFFSET_W-1:0] a5_offset_reg;
  reg [ID_W-1:0] a5_id_reg;

  reg a6_fp_reg;
  reg [RFA_OPC_W-1:0] a6_opc_reg;
  reg [RFA_SIZE_W-1:0] a6_size_reg;
  reg [VALUE_OFFSET_W-1:0] a6_offset_reg;
  reg [ID_W-1:0] a6_id_reg;

  reg a7_fp_reg;

  // Way of S8 to S12, for the read-out and scrub checks
  reg [LATE_LAST:LATE_FIRST] late_fp_reg;
  reg [INDEX_W-1:0] late_index_reg[LATE_FIRST:LATE_LAST];

  // STAGE REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      a5_valid_reg   <= 1'b0;
      a6_valid_reg   <= 1'b0;
      a7_valid_reg   <= 1'b0;
      late_valid_reg <= {LATE_STAGES{1'b0}};
    end else begin
      a5_valid_reg <= is_valid;
      a6_valid_reg <= a5_valid_reg;
      a7_valid_reg <= a6_valid_reg;
      late_valid_reg[8] <= a7_valid_reg;
      late_valid_reg[9] <= late_valid_reg[8];
      late_valid_reg[10] <= late_valid_reg[9];
      late_valid_reg[11] <= late_valid_reg[10] && late_fp_reg[10];
      late_valid_reg[12] <= late_valid_reg[11];
    end
  end

  always @(posedge clk) begin
    a5_index_reg      <= is_index;
    a5_bank_reg       <= is_bank;
    a5_two_reg        <= is_two;
    a5_skip_reg       <= is_skip_read;
    a5_fp_reg         <= is_fp;
    a5_opc_reg        <= is_opc;
    a5_size_reg       <= is_size;
    a5_offset_reg     <= is_offset;
    a5_id_reg         <= is_id;
    a6_index_reg      <= a5_index_reg;
    a6_bank_reg       <= a5_bank_reg;
    a6_two_reg        <= a5_two_reg;
    a6_fp_reg         <= a5_fp_reg;
    a6_opc_reg        <= a5_opc_reg;
    a6_size_reg       <= a5_size_reg;
    a6_offset_reg     <= a5_offset_reg;
    a6_id_reg         <= a5_id_reg;
    a7_index_reg      <= a6_index_reg;
    a7_bank_reg       <= a6_bank_reg;
    a7_two_reg        <= a6_two_reg;
    a7_fp_reg         <= a6_fp_reg;
    a7_opc_reg        <= a6_opc_reg;
    a7_size_reg       <= a6_size_reg;
    a7_offset_reg     <= a6_offset_reg;
    a7_id_reg         <= a6_id_reg;
    late_fp_reg[8]    <= a7_fp_reg;
    late_two_reg[8]   <= a7_two_reg;
    late_index_reg[8] <= a7_index_reg;
    for (stage = LATE_FIRST + 1; stage <= LATE_LAST; stage = stage + 1) begin
      late_fp_reg[stage] <= late_fp_reg[stage-1];
      late_two_reg[stage] <= late_two_reg[stage-1];
      late_index_reg[stage] <= late_index_reg[stage-1];
    end
  end

  // IN-FLIGHT CHECKS
  function automatic atomic_on_way;
    input [INDEX_W-1:0] index;
    integer s;
    begin
      atomic_on_way = (is_valid && (is_index == index))
                      || (a5_valid_reg && (a5_index_reg == index))
                      || (a6_valid_reg && (a6_index_reg == index))
                      || (a7_valid_reg && (a7_index_reg == index));
      for (s = LATE_FIRST; s <= LATE_LAST; s = s + 1) begin
        atomic_on_way = atomic_on_way || (late_valid_reg[s] && (late_index_reg[s] == index));
      end
    end
  endfunction

  assign rdo_way_atomic   = atomic_on_way(rdo_index);
  assign scrub_way_atomic = atomic_on_way(scrub_index);
  assign vic_way_atomic   = atomic_on_way(vic_index);

endmodule
