// Snoop match of the tag stage, read from the registered way records of the snoop's set.
`include "rfa_widths.vh"

module rfa_cache_match #(
    parameter integer NUM_SET = `RFA_NUM_SET,
    parameter integer NUM_WAY = `RFA_NUM_WAY,
    parameter integer SET_W = $clog2(NUM_SET),
    parameter integer WAY_W = $clog2(NUM_WAY),
    parameter integer INDEX_W = SET_W + WAY_W,
    parameter integer NUM_WAYS_ALL = NUM_SET * NUM_WAY,
    parameter integer LINE_W = `RFA_LINE_W,
    parameter integer TAG_W = LINE_W - SET_W,
    parameter integer STATE_W = 3,  // way state encoding
    parameter integer REC_WIDTH = 12,  // bits of one way record
    parameter integer SNOOP_KIND_W = 3
) (
    input wire clk,
    input wire rst_n,

    // REGISTERED WAY RECORDS AND UPDATE RECORDS
    input wire [NUM_WAYS_ALL*REC_WIDTH-1:0] way_rec,
    input wire [NUM_WAYS_ALL*TAG_W-1:0] way_tag,
    input wire [`RFA_TAG_UPD_NUM-1:0] upd_valid,
    input wire [`RFA_TAG_UPD_NUM*INDEX_W-1:0] upd_index,
    input wire [`RFA_TAG_UPD_DATA_W-1:0] upd_data,
    input wire lk_pin,  // the I3 lookup record pins its way in this cycle
    input wire [INDEX_W-1:0] lk_pin_index,
    input wire scrub_pin_set,  // a scrub starts in this cycle
    input wire [INDEX_W-1:0] scrub_pin_set_index,

    // SNOOP
    input wire               co_snp_valid,
    input wire [ LINE_W-1:0] co_snp_line,
    input wire               yield_fire,
    input wire [INDEX_W-1:0] yield_index,

    // DECISION, APPLIED TO THE WAY AT THE END OF THE CYCLE
    output reg [  WAY_W-1:0] snp_way,
    output reg               snp_arm,
    output reg               snp_state_write,
    output reg               snp_wait_write,
    output reg [STATE_W-1:0] snp_state,

    // RESULT, REGISTERED FOR RFA_COH
    output reg [SNOOP_KIND_W-1:0] ca_snp_kind,
    output reg [       SET_W-1:0] ca_snp_set,
    output reg [       WAY_W-1:0] ca_snp_way
);

  `include "rfa_cache_way.vh"

  // SNOOP MATCH KINDS
  localparam [SNOOP_KIND_W-1:0] SK_MISS = 3'd0;
  localparam [SNOOP_KIND_W-1:0] SK_IDLE = 3'd1;
  localparam [SNOOP_KIND_W-1:0] SK_CHAIN = 3'd2;
  localparam [SNOOP_KIND_W-1:0] SK_PEND = 3'd3;
  localparam [SNOOP_KIND_W-1:0] SK_GONE = 3'd4;

  function automatic [SNOOP_KIND_W-1:0] kind_of;
    input [REC_W-1:0] current;
    begin
      case (current[REC_STATE+:STATE_W])
        WS_PEND: kind_of = SK_PEND;
        WS_VALID, WS_HELD: kind_of = idle_of(current) ? SK_IDLE : SK_CHAIN;
        default: kind_of = SK_GONE;
      endcase
    end
  endfunction

  // LINE FIELDS
  wire    [       SET_W-1:0] snp_set = co_snp_line[SET_W-1:0];
  wire    [       TAG_W-1:0] snp_tag = co_snp_line[LINE_W-1:SET_W];

  // WAYS OF THE SNOOP'S SET
  // Each way is read from its registers with this cycle's update records applied. The
  // pin of an allocated I3 lookup, a scrub that starts now and a yield taken now count
  // already, so the snoop finds that way CHAIN and holds it rather than taking a line that
  // is in use. A way that a yield takes is armed by the yield alone.
  reg     [       REC_W-1:0] set_rec                               [0:NUM_WAY-1];
  reg     [     NUM_WAY-1:0] snp_match;
  reg     [     INDEX_W-1:0] sw_index;
  reg     [       REC_W-1:0] match_rec;
  reg     [SNOOP_KIND_W-1:0] snp_kind;
  integer                    sw;

  always @(*) begin
    for (sw = 0; sw < NUM_WAY; sw = sw + 1) begin
      sw_index = {snp_set, sw[WAY_W-1:0]};
      set_rec[sw] = way_update(way_rec[sw_index*REC_W+:REC_W],
                               way_hits(upd_valid, upd_index, sw_index), upd_data);
      if (lk_pin && (lk_pin_index == sw_index)) begin
        set_rec[sw][REC_CHAIN] = 1'b1;
      end
      if (scrub_pin_set && (scrub_pin_set_index == sw_index)) begin
        set_rec[sw][REC_SCRUB] = 1'b1;
      end
      if (yield_fire && (yield_index == sw_index)) begin
        set_rec[sw][REC_STATE+:STATE_W] = WS_HELD;
        set_rec[sw][REC_YIELD] = 1'b1;
      end
      snp_match[sw] = (set_rec[sw][REC_STATE+:STATE_W] != WS_INV)
          && (way_tag[sw_index*TAG_W+:TAG_W] == snp_tag);
    end
    snp_way   = lowest(snp_match);
    match_rec = set_rec[snp_way];
    snp_kind  = SK_MISS;
    if (snp_match != {NUM_WAY{1'b0}}) begin
      snp_kind = kind_of(match_rec);
    end

    // Only the match that makes the way HELD arms the tracker. A way that is HELD already
    // is under a yield, and rfa_coh answers that snoop from the yield's writeback slot.
    snp_arm = 1'b0;
    snp_state = WS_HELD;
    snp_state_write = 1'b0;
    snp_wait_write = 1'b0;
    if (co_snp_valid) begin
      if (snp_kind == SK_IDLE) begin
        snp_state = WS_SNOOPED;
        snp_state_write = 1'b1;
      end else if (snp_kind == SK_CHAIN) begin
        snp_arm = (match_rec[REC_STATE+:STATE_W] == WS_VALID);
        snp_state_write = 1'b1;
      end else if (snp_kind == SK_PEND) begin
        snp_arm = !match_rec[REC_SNP_WAIT];
        snp_wait_write = 1'b1;
      end
    end
  end

  // REGISTERED RESULT
  always @(posedge clk) begin
    if (!rst_n) begin
      ca_snp_kind <= SK_MISS;
    end else begin
      ca_snp_kind <= snp_kind;
    end
  end

  always @(posedge clk) begin
    ca_snp_set <= snp_set;
    ca_snp_way <= snp_way;
  end

endmodule
