// Victim pick of the tag stage, read from the cycle view and the registered replacement tree.
`include "rfa_widths.vh"

module rfa_cache_victim #(
    parameter integer NUM_SET = `RFA_NUM_SET,
    parameter integer NUM_WAY = `RFA_NUM_WAY,
    parameter integer SET_W = $clog2(NUM_SET),
    parameter integer WAY_W = $clog2(NUM_WAY),
    parameter integer NUM_WAYS_ALL = NUM_SET * NUM_WAY,
    parameter integer LINE_W = `RFA_LINE_W,
    parameter integer TAG_W = LINE_W - SET_W,
    parameter integer PLRU_W = NUM_WAY - 1  // tree bits of one set
) (
    // CYCLE VIEW
    input wire [      NUM_WAYS_ALL-1:0] way_candidate,
    input wire [      NUM_WAYS_ALL-1:0] way_empty,      // INV or REACQ
    input wire [      NUM_WAYS_ALL-1:0] way_reacq,
    input wire [      NUM_WAYS_ALL-1:0] way_valid,
    input wire [NUM_WAYS_ALL*TAG_W-1:0] way_tag,
    input wire [    NUM_SET*PLRU_W-1:0] plru_tree,

    // MISS
    input  wire              tr_miss_valid,
    input  wire [LINE_W-1:0] tr_miss_line,
    input  wire              co_mb_ok,
    output reg               ca_miss_ack,
    output reg  [ WAY_W-1:0] ca_miss_way,
    output reg               ca_vic_valid,
    output wire [LINE_W-1:0] ca_vic_line,

    // OTHER DECISIONS OF THE CYCLE
    input wire              snp_take,  // IDLE or CHAIN match
    input wire [ SET_W-1:0] snp_set,
    input wire [ WAY_W-1:0] snp_way,
    input wire              lk_pin,
    input wire [LINE_W-1:0] lk_line,
    input wire [ WAY_W-1:0] lk_way
);

  // SIZES
  localparam integer LAST_WAY = NUM_WAY - 1;
  localparam integer NO_MATCH_WAY = NUM_WAY - 2;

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

  // Tree pseudo-LRU restricted to the allowed ways. The tree is stored as a heap (node n
  // has children 2n+1 and 2n+2), and a set node points at the older half.
  function automatic [WAY_W-1:0] plru_pick;
    input [PLRU_W-1:0] tree;
    input [NUM_WAY-1:0] allowed;
    integer level;
    integer node;
    integer position;
    integer fw;
    reg left_any;
    reg right_any;
    reg go_right;
    begin
      node = 0;
      for (level = 0; level < WAY_W; level = level + 1) begin
        position  = node - ((1 << level) - 1);
        left_any  = 1'b0;
        right_any = 1'b0;
        for (fw = 0; fw < NUM_WAY; fw = fw + 1) begin
          if ((fw >> (WAY_W - level - 1)) == 2 * position) begin
            left_any = left_any || allowed[fw];
          end
          if ((fw >> (WAY_W - level - 1)) == 2 * position + 1) begin
            right_any = right_any || allowed[fw];
          end
        end
        go_right = tree[node] ? right_any : !left_any;
        node = 2 * node + (go_right ? 2 : 1);
      end
      plru_pick = node[WAY_W-1:0] - PLRU_W[WAY_W-1:0];
    end
  endfunction

  // LINE FIELDS
  wire    [        SET_W-1:0] miss_set = tr_miss_line[SET_W-1:0];
  wire    [        TAG_W-1:0] miss_tag = tr_miss_line[LINE_W-1:SET_W];

  // VICTIM OR THE LINE'S OWN REACQ WAY
  reg     [      NUM_WAY-1:0] miss_own;
  reg     [      NUM_WAY-1:0] miss_allowed;
  reg     [      NUM_WAY-1:0] miss_empty;
  reg     [      NUM_WAY-1:0] miss_valid_set;
  reg     [NUM_WAY*TAG_W-1:0] miss_tags;
  reg     [        WAY_W-1:0] plru_way;
  reg     [        WAY_W-1:0] own_way;
  reg     [        WAY_W-1:0] empty_way;
  reg                         pick_ok;
  reg                         snp_conflict;
  reg                         lk_conflict;
  integer                     w;

  always @(*) begin
    for (w = 0; w < NUM_WAY; w = w + 1) begin
      miss_tags[w*TAG_W+:TAG_W] = way_tag[{miss_set, w[WAY_W-1:0]}*TAG_W+:TAG_W];
      miss_own[w] = way_reacq[{miss_set, w[WAY_W-1:0]}]
          && (way_tag[{miss_set, w[WAY_W-1:0]}*TAG_W+:TAG_W] == miss_tag);
      miss_allowed[w] = way_candidate[{miss_set, w[WAY_W-1:0]}];
      miss_empty[w] = miss_allowed[w] && way_empty[{miss_set, w[WAY_W-1:0]}];
      miss_valid_set[w] = way_valid[{miss_set, w[WAY_W-1:0]}];
    end

    // Functions are called outside the branches so that no call result is held.
    plru_way  = plru_pick(plru_tree[miss_set*PLRU_W+:PLRU_W], miss_allowed);
    own_way   = lowest(miss_own);
    empty_way = lowest(miss_empty);
    if (miss_own != {NUM_WAY{1'b0}}) begin
      ca_miss_way = own_way;
    end else if (miss_empty != {NUM_WAY{1'b0}}) begin
      ca_miss_way = empty_way;
    end else begin
      ca_miss_way = plru_way;
    end
    pick_ok = (miss_own != {NUM_WAY{1'b0}}) || (miss_allowed != {NUM_WAY{1'b0}});
    ca_vic_valid = (miss_own == {NUM_WAY{1'b0}}) && miss_valid_set[ca_miss_way];

    // The snoop match and an allocating hit of the same cycle win over the pick. The pick
    // is not redone around them, because that would put their paths in front of it, and
    // the tracker asks again in the next cycle instead.
    snp_conflict = snp_take && (snp_set == miss_set) && (snp_way == ca_miss_way);
    lk_conflict = lk_pin && (lk_line[SET_W-1:0] == miss_set) && (lk_way == ca_miss_way)
        && (lk_line != tr_miss_line);
    ca_miss_ack = tr_miss_valid && co_mb_ok && pick_ok && !snp_conflict && !lk_conflict;
  end

  assign ca_vic_line = {miss_tags[ca_miss_way*TAG_W+:TAG_W], miss_set};

endmodule
