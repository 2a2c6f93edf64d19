// Completion of S10, and write and event outputs of the ALU writes of S10 and S12.
`include "rfa_widths.vh"

module rfa_cache_done #(
    parameter integer SET_W       = `RFA_SET_W,
    parameter integer INDEX_W     = SET_W + `RFA_WAY_W,
    parameter integer PASS_TAG_W  = 40,
    parameter integer READ_KIND_W = 2,
    parameter integer TAG_ID_LSB  = 10                   // atomic id in the pass tag
) (
    input wire clk,
    input wire rst_n,

    // ALU WRITE
    input wire                     xr_valid,
    input wire [      INDEX_W-1:0] xr_index,    // {set, way} of the first granule
    input wire [              1:0] xr_wr_en,
    input wire [`RFA_STATUS_W-1:0] xr_status,
    input wire [   PASS_TAG_W-1:0] xr_tag,
    input wire                     fadd_in_s11,

    // ALU COMPLETION
    input wire                     xc_valid,
    input wire [`RFA_STATUS_W-1:0] xc_status,
    input wire [ `RFA_VALUE_W-1:0] xc_value,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   PASS_TAG_W-1:0] xc_tag,     // only the atomic id is read
    /* verilator lint_on UNUSEDSIGNAL */

    // PSEUDO-OPERATION RESULTS
    input wire                   fill_done_valid,
    input wire [    INDEX_W-1:0] fill_done_index,
    input wire                   rdo_read_valid,
    input wire [    INDEX_W-1:0] rdo_read_index,
    input wire [READ_KIND_W-1:0] rdo_read_kind,

    // COMPLETION
    output wire                     cp_valid,
    output wire [   `RFA_TRK_W-1:0] cp_entry,
    output wire [   `RFA_RID_W-1:0] cp_rid,
    output wire [   `RFA_SEQ_W-1:0] cp_seq,
    output wire [  `RFA_POOL_W-1:0] cp_pool,
    output wire [`RFA_STATUS_W-1:0] cp_status,
    output wire [ `RFA_VALUE_W-1:0] cp_value,

    // CACHE EVENTS
    output reg [             2:0] ca_ev_valid,
    output reg [     3*SET_W-1:0] ca_ev_set,
    output reg [3*`RFA_WAY_W-1:0] ca_ev_way,
    output reg                    ca_ev_lost_yield,
    output reg                    ca_mon_valid,
    output reg [  `RFA_RID_W-1:0] ca_mon_rid,
    output reg [       SET_W-1:0] ca_mon_set,
    output reg [  `RFA_WAY_W-1:0] ca_mon_way
);

  `include "rfa_defs.vh"

  localparam integer WAY_W = RFA_WAY_W;

  // ATOMIC ID FIELDS
  localparam integer ID_ENTRY_LSB = 0;
  localparam integer ID_RID_LSB = ID_ENTRY_LSB + RFA_TRK_W;
  localparam integer ID_SEQ_LSB = ID_RID_LSB + RFA_RID_W;
  localparam integer ID_POOL_LSB = ID_SEQ_LSB + RFA_SEQ_W;
  localparam integer ID_MON = ID_POOL_LSB + RFA_POOL_W;

  // EVENT CHANNELS
  localparam integer EV_FILL_DONE = 0;
  localparam integer EV_LOST = 1;
  localparam integer EV_WRITE = 2;

  localparam [READ_KIND_W-1:0] RK_YIELD = 2'd2;

  // COMPLETION
  assign cp_valid  = xc_valid;
  assign cp_pool   = xc_tag[TAG_ID_LSB+ID_POOL_LSB+:RFA_POOL_W];
  assign cp_seq    = xc_tag[TAG_ID_LSB+ID_SEQ_LSB+:RFA_SEQ_W];
  assign cp_rid    = xc_tag[TAG_ID_LSB+ID_RID_LSB+:RFA_RID_W];
  assign cp_entry  = xc_tag[TAG_ID_LSB+ID_ENTRY_LSB+:RFA_TRK_W];
  assign cp_status = xc_status;
  assign cp_value  = xc_value;

  // EVENTS
  // An FADD in S11 was issued ahead of the MON_ARM in S10 but writes one cycle later. Hold
  // the arm back a cycle so that it meets that WRITE event, which the monitors take as
  // ordered before the arm.
  wire mon_done = xr_valid && xr_tag[TAG_ID_LSB+ID_MON] && (xr_status == RFA_ST_OK);
  reg  mon_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ca_ev_valid  <= {(EV_WRITE + 1) {1'b0}};
      ca_mon_valid <= 1'b0;
      mon_held_reg <= 1'b0;
    end else begin
      ca_ev_valid[EV_FILL_DONE] <= fill_done_valid;
      ca_ev_valid[EV_LOST] <= rdo_read_valid;
      ca_ev_valid[EV_WRITE] <= xr_valid && (xr_wr_en != 2'd0) && (xr_status == RFA_ST_OK);
      ca_mon_valid <= (mon_done && !fadd_in_s11) || mon_held_reg;
      mon_held_reg <= mon_done && fadd_in_s11;
    end
  end

  always @(posedge clk) begin
    ca_ev_set[EV_FILL_DONE*SET_W+:SET_W] <= fill_done_index[INDEX_W-1:WAY_W];
    ca_ev_way[EV_FILL_DONE*WAY_W+:WAY_W] <= fill_done_index[WAY_W-1:0];
    ca_ev_set[EV_LOST*SET_W+:SET_W]      <= rdo_read_index[INDEX_W-1:WAY_W];
    ca_ev_way[EV_LOST*WAY_W+:WAY_W]      <= rdo_read_index[WAY_W-1:0];
    ca_ev_lost_yield                     <= (rdo_read_kind == RK_YIELD);
    ca_ev_set[EV_WRITE*SET_W+:SET_W]     <= xr_index[WAY_W+:SET_W];
    ca_ev_way[EV_WRITE*WAY_W+:WAY_W]     <= xr_index[WAY_W-1:0];
    if (!mon_held_reg) begin
      ca_mon_rid <= xr_tag[TAG_ID_LSB+ID_RID_LSB+:RFA_RID_W];
      ca_mon_set <= xr_index[WAY_W+:SET_W];
      ca_mon_way <= xr_index[WAY_W-1:0];
    end
  end

endmodule
