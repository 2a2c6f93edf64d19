// Same-granule forward pick for one granule of the operation in S8.
`include "rfa_widths.vh"
module rfa_alu_fwd #(
    parameter integer GRAN_ID_W = `RFA_SET_W + `RFA_WAY_W + `RFA_BANK_W,
    parameter integer ROW_W = `RFA_GRAN_W,
    parameter integer NUM_SLOT = 2,  // granules of one result, fixed
    parameter integer HALF_W = ROW_W / 2  // derived, leave at default
) (
    input wire [GRAN_ID_W-1:0] gran,

    // OPERATION ONE AHEAD (S9), LOW HALVES ONLY
    input wire [          NUM_SLOT-1:0] s9_slot_live,
    input wire [NUM_SLOT*GRAN_ID_W-1:0] s9_gran,
    input wire [   NUM_SLOT*HALF_W-1:0] s9_fwd_lo,
    input wire [          NUM_SLOT-1:0] s9_poison,

    // OPERATION TWO AHEAD (RESULT REGISTER)
    input wire [          NUM_SLOT-1:0] xr_slot_live,
    input wire [NUM_SLOT*GRAN_ID_W-1:0] xr_gran,
    input wire [    NUM_SLOT*ROW_W-1:0] xr_row,
    input wire [          NUM_SLOT-1:0] xr_poison,

    // ROW READ FROM THE BANK
    input wire [ROW_W-1:0] ram_row,
    input wire             ram_poison,

    output reg  [HALF_W-1:0] old_lo,
    output reg  [HALF_W-1:0] old_hi,       // zero on a hit one ahead
    output reg               poison,
    output wire              hit_s9,
    output wire              hit_s9_slot,
    output wire              hit_any
);

  `include "rfa_defs.vh"

  // SLOT MATCH
  wire [NUM_SLOT-1:0] match_s9;
  wire [NUM_SLOT-1:0] match_xr;

  genvar k;
  generate
    for (k = 0; k < NUM_SLOT; k = k + 1) begin : g_slot
      assign match_s9[k] = s9_slot_live[k] && (s9_gran[k*GRAN_ID_W+:GRAN_ID_W] == gran);
      assign match_xr[k] = xr_slot_live[k] && (xr_gran[k*GRAN_ID_W+:GRAN_ID_W] == gran);
    end
  endgenerate

  wire hit_xr = |match_xr;

  assign hit_s9      = |match_s9;
  assign hit_s9_slot = match_s9[1];
  assign hit_any     = hit_s9 || hit_xr;

  // PICK
  // The operation one ahead gives only its low half now. Its high half is taken from the
  // result register one cycle later, which keeps the carry chain split across S8 and S9.
  always @(*) begin
    if (hit_s9) begin
      old_lo = match_s9[1] ? s9_fwd_lo[HALF_W+:HALF_W] : s9_fwd_lo[0+:HALF_W];
      old_hi = {HALF_W{1'b0}};
      poison = match_s9[1] ? s9_poison[1] : s9_poison[0];
    end else if (hit_xr) begin
      old_lo = match_xr[1] ? xr_row[ROW_W+:HALF_W] : xr_row[0+:HALF_W];
      old_hi = match_xr[1] ? xr_row[ROW_W+HALF_W+:HALF_W] : xr_row[HALF_W+:HALF_W];
      poison = match_xr[1] ? xr_poison[1] : xr_poison[0];
    end else begin
      old_lo = ram_row[0+:HALF_W];
      old_hi = ram_row[HALF_W+:HALF_W];
      poison = ram_poison;
    end
  end

endmodule
