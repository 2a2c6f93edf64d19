// Snoop match and request lookup of the tag stage, both read from the cycle view.
`include "rfa_widths.vh"

module rfa_cache_match #(
    parameter integer NUM_SET = `RFA_NUM_SET,
    parameter integer NUM_WAY = `RFA_NUM_WAY,
    parameter integer SET_W = $clog2(NUM_SET),
    parameter integer WAY_W = $clog2(NUM_WAY),
    parameter integer NUM_WAYS_ALL = NUM_SET * NUM_WAY,
    parameter integer LINE_W = `RFA_LINE_W,
    parameter integer TAG_W = LINE_W - SET_W,
    parameter integer STATE_W = 3,  // way state encoding
    parameter integer SNOOP_KIND_W = 3
) (
    // CYCLE VIEW
    input wire [NUM_WAYS_ALL*STATE_W-1:0] view_state,
    input wire [        NUM_WAYS_ALL-1:0] view_idle,      // VALID with nothing pinning it
    input wire [        NUM_WAYS_ALL-1:0] view_snp_wait,
    input wire [  NUM_WAYS_ALL*TAG_W-1:0] way_tag,

    // SNOOP MATCH
    input  wire                    co_snp_valid,
    input  wire [      LINE_W-1:0] co_snp_line,
    output reg  [SNOOP_KIND_W-1:0] ca_snp_kind,
    output reg  [       WAY_W-1:0] ca_snp_way,
    output reg                     snp_arm,
    output reg                     snp_state_write,
    output reg                     snp_wait_write,
    output reg  [     STATE_W-1:0] snp_state,

    // REQUEST LOOKUP
    input  wire [ LINE_W-1:0] lk_line,
    output reg                ca_lk_hit,
    output reg  [  WAY_W-1:0] ca_lk_way,
    output reg  [STATE_W-1:0] ca_lk_state
);

  // SIZES
  localparam integer LAST_WAY = NUM_WAY - 1;
  localparam integer NO_MATCH_WAY = NUM_WAY - 2;

  // WAY STATES
  localparam [STATE_W-1:0] WS_INV = 3'd0;
  localparam [STATE_W-1:0] WS_PEND = 3'd1;
  localparam [STATE_W-1:0] WS_VALID = 3'd2;
  localparam [STATE_W-1:0] WS_HELD = 3'd3;
  localparam [STATE_W-1:0] WS_SNOOPED = 3'd4;

  // SNOOP MATCH KINDS
  localparam [SNOOP_KIND_W-1:0] SK_MISS = 3'd0;
  localparam [SNOOP_KIND_W-1:0] SK_IDLE = 3'd1;
  localparam [SNOOP_KIND_W-1:0] SK_CHAIN = 3'd2;
  localparam [SNOOP_KIND_W-1:0] SK_PEND = 3'd3;
  localparam [SNOOP_KIND_W-1:0] SK_GONE = 3'd4;

  // An empty mask gives way NUM_WAY-2, which no caller uses.
  function automatic [WAY_W-1:0] lowest;
    input [NUM_WAY-1:0] mask;
    integer fw;
    begin
      lowest = NO_MATCH_WAY[WAY_W-1:0];
      if (mask != {NUM_WAY{1'b0}}) begin
        lowest = LAST_WAY[WAY_W-1:0];
      end
      for (fw = NUM_WAY - 2; fw >= 0; fw = fw - 1) begin
        if (mask[fw]) begin
          lowest = fw[WAY_W-1:0];
        end
      end
    end
  endfunction

  function automatic [SNOOP_KIND_W-1:0] kind_of;
    input [STATE_W-1:0] way_st;
    input idle;
    begin
      case (way_st)
        WS_PEND: kind_of = SK_PEND;
        WS_VALID, WS_HELD: kind_of = idle ? SK_IDLE : SK_CHAIN;
        default: kind_of = SK_GONE;
      endcase
    end
  endfunction

  // LINE FIELDS
  wire    [       SET_W-1:0] snp_set = co_snp_line[SET_W-1:0];
  wire    [       TAG_W-1:0] snp_tag = co_snp_line[LINE_W-1:SET_W];
  wire    [       SET_W-1:0] lk_set = lk_line[SET_W-1:0];
  wire    [       TAG_W-1:0] lk_tag = lk_line[LINE_W-1:SET_W];

  // A line sits in at most one way of its set, so a snoop and a lookup of one line name
  // one way. The lookup folds in the snoop's result from its own copy of that way.
  wire                       same_line = co_snp_valid && (co_snp_line == lk_line);

  reg     [     NUM_WAY-1:0] snp_match;
  reg     [     NUM_WAY-1:0] lk_match;
  reg     [     NUM_WAY-1:0] lk_idle_set;
  reg     [     STATE_W-1:0] snp_way_state;
  reg     [     STATE_W-1:0] lk_way_state;
  reg     [SNOOP_KIND_W-1:0] lk_snp_kind;
  integer                    sw;
  integer                    lw;

  // SNOOP MATCH
  always @(*) begin
    for (sw = 0; sw < NUM_WAY; sw = sw + 1) begin
      snp_match[sw] = (view_state[{snp_set, sw[WAY_W-1:0]}*STATE_W+:STATE_W] != WS_INV)
          && (way_tag[{snp_set, sw[WAY_W-1:0]}*TAG_W+:TAG_W] == snp_tag);
    end
    ca_snp_way = lowest(snp_match);
    snp_way_state = view_state[{snp_set, ca_snp_way}*STATE_W+:STATE_W];
    ca_snp_kind = SK_MISS;
    if (snp_match != {NUM_WAY{1'b0}}) begin
      ca_snp_kind = kind_of(snp_way_state, view_idle[{snp_set, ca_snp_way}]);
    end

    // Only the match that makes the way HELD arms the tracker. A way that is HELD already
    // is under a yield, and rfa_coh answers that snoop from the yield's writeback slot.
    snp_arm = 1'b0;
    snp_state = WS_HELD;
    snp_state_write = 1'b0;
    snp_wait_write = 1'b0;
    if (co_snp_valid) begin
      if (ca_snp_kind == SK_IDLE) begin
        snp_state = WS_SNOOPED;
        snp_state_write = 1'b1;
      end else if (ca_snp_kind == SK_CHAIN) begin
        snp_arm = (snp_way_state == WS_VALID);
        snp_state_write = 1'b1;
      end else if (ca_snp_kind == SK_PEND) begin
        snp_arm = !view_snp_wait[{snp_set, ca_snp_way}];
        snp_wait_write = 1'b1;
      end
    end
  end

  // REQUEST LOOKUP
  always @(*) begin
    for (lw = 0; lw < NUM_WAY; lw = lw + 1) begin
      lk_match[lw] = (view_state[{lk_set, lw[WAY_W-1:0]}*STATE_W+:STATE_W] != WS_INV)
          && (way_tag[{lk_set, lw[WAY_W-1:0]}*TAG_W+:TAG_W] == lk_tag);
      lk_idle_set[lw] = view_idle[{lk_set, lw[WAY_W-1:0]}];
    end
    ca_lk_hit = lk_match != {NUM_WAY{1'b0}};
    ca_lk_way = lowest(lk_match);
    lk_way_state = view_state[{lk_set, ca_lk_way}*STATE_W+:STATE_W];
    lk_snp_kind = kind_of(lk_way_state, lk_idle_set[ca_lk_way]);
    ca_lk_state = ca_lk_hit ? lk_way_state : WS_INV;
    if (ca_lk_hit && same_line) begin
      if (lk_snp_kind == SK_IDLE) begin
        ca_lk_state = WS_SNOOPED;
      end else if (lk_snp_kind == SK_CHAIN) begin
        ca_lk_state = WS_HELD;
      end
    end
  end

endmodule
