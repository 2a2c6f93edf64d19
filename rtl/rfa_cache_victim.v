// Victim pick of the tag stage, read from the cycle view and the registered replacement tree.
`include "rfa_widths.vh"

module rfa_cache_victim #(
    parameter integer NUM_SET = `RFA_NUM_SET,
    parameter integer NUM_WAY = `RFA_NUM_WAY,
    parameter integer SET_W = $clog2(NUM_SET),
    parameter integer WAY_W = $clog2(NUM_WAY),
    parameter integer INDEX_W = SET_W + WAY_W,
    parameter integer NUM_WAYS_ALL = NUM_SET * NUM_WAY,
    parameter integer LINE_W = `RFA_LINE_W,
    parameter integer TAG_W = LINE_W - SET_W,
    parameter integer PLRU_W = NUM_WAY - 1  // tree bits of one set
) (
    input wire clk,
    input wire rst_n,

    // NEXT WAY STATE, FOR THE CANDIDATE OF THE NEXT CYCLE
    input wire [  NUM_WAYS_ALL-1:0] next_candidate,
    input wire [  NUM_WAYS_ALL-1:0] next_empty,      // INV or REACQ
    input wire [  NUM_WAYS_ALL-1:0] next_valid,
    input wire [NUM_SET*PLRU_W-1:0] next_tree,

    // CYCLE VIEW
    input wire [      NUM_WAYS_ALL-1:0] way_reacq,
    input wire [NUM_WAYS_ALL*TAG_W-1:0] way_tag,
    input wire [           NUM_SET-1:0] set_usable,
    input wire [      NUM_WAYS_ALL-1:0] way_blocked, // quarantined or asked for

    // MISS
    input  wire              tr_miss_valid,
    input  wire [LINE_W-1:0] tr_miss_line,
    input  wire              co_mb_ok,
    output reg               ca_miss_ack,
    output reg  [ WAY_W-1:0] ca_miss_way,
    output reg               ca_vic_valid,
    output wire [LINE_W-1:0] ca_vic_line,

    // OTHER DECISIONS AND UPDATES OF THE CYCLE
    input wire               snp_take,             // IDLE or CHAIN match
    input wire [  SET_W-1:0] snp_set,
    input wire [  WAY_W-1:0] snp_way,
    input wire               lk_pin,
    input wire [ LINE_W-1:0] lk_line,
    input wire [  WAY_W-1:0] lk_way,
    input wire               scrub_pin_set,
    input wire [INDEX_W-1:0] scrub_pin_set_index,
    input wire               rdo_accept_valid,
    input wire [INDEX_W-1:0] rdo_accept_index,
    input wire               yield_fire,
    input wire [INDEX_W-1:0] yield_index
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

  // CANDIDATE OF EACH SET
  // The victim of every set is chosen a cycle ahead from the next way state, so that the
  // pick itself is a select by the set of tr_miss_line. A way freed in a cycle is offered
  // only from the next one.
  reg     [NUM_SET*WAY_W-1:0] cand_way_next;
  reg     [      NUM_SET-1:0] cand_line_next;
  reg     [NUM_SET*WAY_W-1:0] cand_way_reg;
  reg     [      NUM_SET-1:0] cand_line_reg;  // the candidate holds a line to read out
  reg     [      NUM_WAY-1:0] set_allowed;
  reg     [      NUM_WAY-1:0] set_empty;
  reg     [        WAY_W-1:0] set_plru_way;
  reg     [        WAY_W-1:0] set_empty_way;
  reg     [        WAY_W-1:0] set_way;
  integer                     cs;

  always @(*) begin
    for (cs = 0; cs < NUM_SET; cs = cs + 1) begin
      set_allowed = next_candidate[cs*NUM_WAY+:NUM_WAY];
      set_empty = set_allowed & next_empty[cs*NUM_WAY+:NUM_WAY];
      set_plru_way = plru_pick(next_tree[cs*PLRU_W+:PLRU_W], set_allowed);
      set_empty_way = lowest(set_empty);
      set_way = (set_empty != {NUM_WAY{1'b0}}) ? set_empty_way : set_plru_way;
      cand_way_next[cs*WAY_W+:WAY_W] = set_way;
      cand_line_next[cs] = next_valid[{cs[SET_W-1:0], set_way}];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_way_reg  <= {(NUM_SET * WAY_W) {1'b0}};
      cand_line_reg <= {NUM_SET{1'b0}};
    end else begin
      cand_way_reg  <= cand_way_next;
      cand_line_reg <= cand_line_next;
    end
  end

  // LINE FIELDS
  wire    [  SET_W-1:0] miss_set = tr_miss_line[SET_W-1:0];
  wire    [  TAG_W-1:0] miss_tag = tr_miss_line[LINE_W-1:SET_W];

  // VICTIM OR THE LINE'S OWN REACQ WAY
  reg     [NUM_WAY-1:0] miss_own;
  reg     [  WAY_W-1:0] own_way;
  reg     [  WAY_W-1:0] cand_way;
  reg     [INDEX_W-1:0] cand_index;
  reg                   cand_ok;
  reg                   snp_conflict;
  reg                   lk_conflict;
  reg                   update_conflict;
  integer               w;

  always @(*) begin
    for (w = 0; w < NUM_WAY; w = w + 1) begin
      miss_own[w] = way_reacq[{miss_set, w[WAY_W-1:0]}]
          && (way_tag[{miss_set, w[WAY_W-1:0]}*TAG_W+:TAG_W] == miss_tag);
    end
    own_way = lowest(miss_own);
    cand_way = cand_way_reg[miss_set*WAY_W+:WAY_W];
    cand_index = {miss_set, cand_way};

    // The snoop match and an allocating hit of this cycle win over the candidate, and so
    // do the updates that pin it or take it. The tracker then asks again in the next cycle.
    snp_conflict = snp_take && (snp_set == miss_set) && (snp_way == cand_way);
    lk_conflict = lk_pin && (lk_line[SET_W-1:0] == miss_set) && (lk_way == cand_way)
        && (lk_line != tr_miss_line);
    update_conflict = (scrub_pin_set && (scrub_pin_set_index == cand_index))
        || (rdo_accept_valid && (rdo_accept_index == cand_index))
        || (yield_fire && (yield_index == cand_index)) || way_blocked[cand_index];
    cand_ok = set_usable[miss_set] && !snp_conflict && !lk_conflict && !update_conflict;

    if (miss_own != {NUM_WAY{1'b0}}) begin
      ca_miss_way  = own_way;
      ca_vic_valid = 1'b0;
      ca_miss_ack  = tr_miss_valid && co_mb_ok;
    end else begin
      ca_miss_way  = cand_way;
      ca_vic_valid = cand_line_reg[miss_set];
      ca_miss_ack  = tr_miss_valid && co_mb_ok && cand_ok;
    end
  end

  assign ca_vic_line = {way_tag[cand_index*TAG_W+:TAG_W], miss_set};

endmodule
