// Data bank ports of the cache: the S5 read, fill, scrub rewrite and ALU write of each bank.
`include "rfa_widths.vh"

module rfa_cache_port #(
    parameter integer INDEX_W       = `RFA_SET_W + `RFA_WAY_W,
    parameter integer PSEUDO_KIND_W = 2
) (
    input wire clk,
    input wire rst_n,

    // ATOMIC READ (S5)
    input wire                   a5_valid,
    input wire [    INDEX_W-1:0] a5_index,
    input wire [`RFA_BANK_W-1:0] a5_bank,
    input wire                   a5_two,
    input wire [            1:0] a5_skip,

    // FILL, READ-OUT AND SCRUB READ (S5), SCRUB REWRITE (S8)
    input wire [                PSEUDO_KIND_W-1:0] q5_kind,
    input wire [                      INDEX_W-1:0] q5_index,
    input wire                                     q5_beat,
    input wire [                  `RFA_BEAT_W-1:0] q5_data,
    input wire [      `RFA_BEAT_W/`RFA_GRAN_W-1:0] q5_poison,
    input wire [                PSEUDO_KIND_W-1:0] q8_kind,
    input wire [                      INDEX_W-1:0] q8_index,
    input wire [`RFA_NUM_BANK*`RFA_ROW_DATA_W-1:0] q8_rows,
    input wire [                `RFA_NUM_BANK-1:0] q8_wmask,

    // ALU WRITE (S10, S12)
    input wire [              1:0] xr_need,        // a row of each granule is written
    input wire [  `RFA_BANK_W-1:0] xr_bank0,
    input wire [  `RFA_BANK_W-1:0] xr_bank1,
    input wire [      INDEX_W-1:0] xr_index0,
    input wire [      INDEX_W-1:0] xr_index1,
    input wire [2*`RFA_GRAN_W-1:0] xr_row,
    input wire [              1:0] xr_row_poison,
    input wire [              1:0] xr_ue,

    // BANK PORTS
    output reg [                `RFA_NUM_BANK-1:0] bank_en,
    output reg [                `RFA_NUM_BANK-1:0] bank_we,
    output reg [        `RFA_NUM_BANK*INDEX_W-1:0] bank_addr,
    output reg [`RFA_NUM_BANK*`RFA_ROW_DATA_W-1:0] bank_wrow,  // {poison, data} per bank

    // READS IN FLIGHT
    output reg [`RFA_NUM_BANK-1:0] atomic_rd5,
    output reg [`RFA_NUM_BANK-1:0] pseudo_rd5,
    output reg [`RFA_NUM_BANK-1:0] atomic_rd7_reg,
    output reg [`RFA_NUM_BANK-1:0] pseudo_rd7_reg
);

  `include "rfa_defs.vh"

  localparam integer NUM_BANK = RFA_NUM_BANK;
  localparam integer BANK_W = RFA_BANK_W;
  localparam integer BEAT_BANK_W = BANK_W - 1;
  localparam integer GRAN_W = RFA_GRAN_W;
  localparam integer ROW_DATA_W = RFA_ROW_DATA_W;

  localparam [PSEUDO_KIND_W-1:0] PS_FILL = 2'd1;
  localparam [PSEUDO_KIND_W-1:0] PS_RDO = 2'd2;
  localparam [PSEUDO_KIND_W-1:0] PS_SCRUB = 2'd3;

  localparam [NUM_BANK-1:0] NO_BANK = {NUM_BANK{1'b0}};
  localparam [NUM_BANK-1:0] ALL_BANKS = {NUM_BANK{1'b1}};
  localparam [NUM_BANK-1:0] ONE_BANK = {{(NUM_BANK - 1) {1'b0}}, 1'b1};

  integer port_bank;

  wire [BANK_W-1:0] a5_bank1 = a5_bank + {{(BANK_W - 1) {1'b0}}, 1'b1};

  // PORT CHOICE
  always @(*) begin
    atomic_rd5 = NO_BANK;
    if (a5_valid) begin
      atomic_rd5 = (a5_skip[0] ? NO_BANK : (ONE_BANK << a5_bank)) |
          ((a5_two && !a5_skip[1]) ? (ONE_BANK << a5_bank1) : NO_BANK);
    end
    pseudo_rd5 = ((q5_kind == PS_RDO) || (q5_kind == PS_SCRUB)) ? ALL_BANKS : NO_BANK;

    for (port_bank = 0; port_bank < NUM_BANK; port_bank = port_bank + 1) begin
      bank_en[port_bank] = 1'b0;
      bank_we[port_bank] = 1'b0;
      bank_addr[port_bank*INDEX_W+:INDEX_W] = a5_index;
      bank_wrow[port_bank*ROW_DATA_W+:ROW_DATA_W] = {
        xr_row_poison[0] | xr_ue[0], xr_row[GRAN_W-1:0]
      };
      if (atomic_rd5[port_bank]) begin
        bank_en[port_bank] = 1'b1;
      end
      if (pseudo_rd5[port_bank]) begin
        bank_en[port_bank] = 1'b1;
        bank_addr[port_bank*INDEX_W+:INDEX_W] = q5_index;
      end
      if ((q5_kind == PS_FILL) && (port_bank[BEAT_BANK_W] == q5_beat)) begin
        bank_en[port_bank] = 1'b1;
        bank_we[port_bank] = 1'b1;
        bank_addr[port_bank*INDEX_W+:INDEX_W] = q5_index;
        bank_wrow[port_bank*ROW_DATA_W+:ROW_DATA_W] = {
          q5_poison[port_bank[BEAT_BANK_W-1:0]], q5_data[port_bank[BEAT_BANK_W-1:0]*GRAN_W+:GRAN_W]
        };
      end
      if ((q8_kind == PS_SCRUB) && q8_wmask[port_bank]) begin
        bank_en[port_bank] = 1'b1;
        bank_we[port_bank] = 1'b1;
        bank_addr[port_bank*INDEX_W+:INDEX_W] = q8_index;
        bank_wrow[port_bank*ROW_DATA_W+:ROW_DATA_W] = q8_rows[port_bank*ROW_DATA_W+:ROW_DATA_W];
      end
      if (xr_need[0] && (xr_bank0 == port_bank[BANK_W-1:0])) begin
        bank_en[port_bank] = 1'b1;
        bank_we[port_bank] = 1'b1;
        bank_addr[port_bank*INDEX_W+:INDEX_W] = xr_index0;
        bank_wrow[port_bank*ROW_DATA_W+:ROW_DATA_W] = {
          xr_row_poison[0] | xr_ue[0], xr_row[GRAN_W-1:0]
        };
      end
      if (xr_need[1] && (xr_bank1 == port_bank[BANK_W-1:0])) begin
        bank_en[port_bank] = 1'b1;
        bank_we[port_bank] = 1'b1;
        bank_addr[port_bank*INDEX_W+:INDEX_W] = xr_index1;
        bank_wrow[port_bank*ROW_DATA_W+:ROW_DATA_W] = {
          xr_row_poison[1] | xr_ue[1], xr_row[GRAN_W+:GRAN_W]
        };
      end
    end
  end

  // READ TRACKING (S6, S7)
  reg [NUM_BANK-1:0] atomic_rd6_reg;
  reg [NUM_BANK-1:0] pseudo_rd6_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      atomic_rd6_reg <= NO_BANK;
      pseudo_rd6_reg <= NO_BANK;
      atomic_rd7_reg <= NO_BANK;
      pseudo_rd7_reg <= NO_BANK;
    end else begin
      atomic_rd6_reg <= atomic_rd5;
      pseudo_rd6_reg <= pseudo_rd5;
      atomic_rd7_reg <= atomic_rd6_reg;
      pseudo_rd7_reg <= pseudo_rd6_reg;
    end
  end

endmodule
