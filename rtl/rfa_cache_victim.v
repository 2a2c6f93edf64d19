// Victim pick of the tag stage, from the registered candidate of each set.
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
    parameter integer STATE_W = 3,  // way state encoding
    parameter integer REC_WIDTH = 12,  // bits of one way record
    parameter integer PLRU_W = NUM_WAY - 1  // tree bits of one set
) (
    input wire clk,
    input wire rst_n,

    // CORRECTED STATE WITH THE LOOKUP PIN, FOR THE CANDIDATE OF THE NEXT CYCLE
    input wire [  NUM_WAYS_ALL-1:0] next_candidate,
    input wire [  NUM_WAYS_ALL-1:0] next_empty,      // INV or REACQ
    input wire [NUM_SET*PLRU_W-1:0] next_tree,

    // REGISTERED WAY RECORDS AND UPDATE RECORDS
    input wire [NUM_WAYS_ALL*REC_WIDTH-1:0] way_rec,
    input wire [NUM_WAYS_ALL*TAG_W-1:0] way_tag,
    input wire [`RFA_TAG_UPD_NUM-1:0] upd_valid,
    input wire [`RFA_TAG_UPD_NUM*INDEX_W-1:0] upd_index,
    input wire [`RFA_TAG_UPD_DATA_W-1:0] upd_data,
    input wire [NUM_SET-1:0] set_usable,
    input wire qrt_valid,  // request of the cycle before
    input wire [INDEX_W-1:0] qrt_index,
    input wire [INDEX_W-1:0] qscan_index,

    // MISS
    input  wire              tr_miss_valid,
    input  wire [LINE_W-1:0] tr_miss_line,
    input  wire              tr_miss_new,
    input  wire              co_mb_ok,
    output reg               victim_take,
    output reg  [ WAY_W-1:0] victim_way,
    output reg               victim_line_out, // the way holds a line to read out

    // REGISTERED ACKNOWLEDGE
    output reg              ca_miss_ack,
    output reg [ SET_W-1:0] ca_miss_set,
    output reg [ WAY_W-1:0] ca_miss_way,
    output reg [LINE_W-1:0] ack_line_reg,
    output reg              ca_vic_valid,
    output reg [LINE_W-1:0] ca_vic_line,

    // DECISIONS AND UPDATES THAT WIN OVER THE CANDIDATE
    input wire               co_snp_valid,
    input wire [ LINE_W-1:0] co_snp_line,
    input wire               snp_take,      // IDLE or CHAIN match, registered here
    input wire [INDEX_W-1:0] snp_index,
    input wire               i2_valid,
    input wire               i2_hit,
    input wire [INDEX_W-1:0] i2_index,
    input wire               i3_pin,        // allocated I3 record that hits
    input wire [INDEX_W-1:0] i3_index
);

  `include "rfa_cache_way.vh"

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
  // The victim of every set is chosen a cycle ahead, so that the pick itself is a select by
  // the set of tr_miss_line. The candidate reads the corrected state with the lookup pin of
  // this cycle, but not the snoop match, the pick or the quarantine request of this cycle,
  // which the pick of the next cycle vetoes instead. A way freed in a cycle is offered only
  // from the next one. The way of the I2 record, which is in I3 next cycle, is left out
  // when the set has another candidate, so that a stream of hits does not hold it.
  localparam [NUM_WAY-1:0] ONE_WAY = {{(NUM_WAY - 1) {1'b0}}, 1'b1};

  reg     [NUM_SET*WAY_W-1:0] cand_way_next;
  reg     [NUM_SET*WAY_W-1:0] cand_way_reg;
  reg     [      NUM_WAY-1:0] set_allowed;
  reg     [      NUM_WAY-1:0] set_kept;
  reg     [      NUM_WAY-1:0] set_empty;
  integer                     cs;

  always @(*) begin
    for (cs = 0; cs < NUM_SET; cs = cs + 1) begin
      set_allowed = next_candidate[cs*NUM_WAY+:NUM_WAY];
      set_kept = (i2_valid && i2_hit && (i2_index[INDEX_W-1:WAY_W] == cs[SET_W-1:0]))
          ? (ONE_WAY << i2_index[WAY_W-1:0]) : {NUM_WAY{1'b0}};
      if ((set_allowed & ~set_kept) != {NUM_WAY{1'b0}}) begin
        set_allowed = set_allowed & ~set_kept;
      end
      set_empty = set_allowed & next_empty[cs*NUM_WAY+:NUM_WAY];
      cand_way_next[cs*WAY_W+:WAY_W] = (set_empty != {NUM_WAY{1'b0}}) ? lowest(set_empty) :
          plru_pick(next_tree[cs*PLRU_W+:PLRU_W], set_allowed);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_way_reg <= {(NUM_SET * WAY_W) {1'b0}};
    end else begin
      cand_way_reg <= cand_way_next;
    end
  end

  // SNOOP TAKE OF THE CYCLE BEFORE
  reg               snp_taken_reg;
  reg [INDEX_W-1:0] snp_taken_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_taken_reg <= 1'b0;
    end else begin
      snp_taken_reg <= snp_take;
    end
  end

  always @(posedge clk) begin
    snp_taken_index_reg <= snp_index;
  end

  // LINE FIELDS
  wire    [  SET_W-1:0] miss_set = tr_miss_line[SET_W-1:0];
  wire    [  TAG_W-1:0] miss_tag = tr_miss_line[LINE_W-1:SET_W];
  wire    [  TAG_W-1:0] snp_tag = co_snp_line[LINE_W-1:SET_W];
  wire                  snp_in_set = co_snp_valid && (co_snp_line[SET_W-1:0] == miss_set);

  // VICTIM OR THE LINE'S OWN REACQ WAY
  // Every veto reads a register, a decode of registers or an update record, never a
  // decision of this cycle. The four ways of the miss set are read side by side, and the
  // registered candidate way selects their flags. No acknowledge follows another, so that
  // the tracker can show the next miss before the cache takes one, and so that the
  // candidate need not see the pick.
  reg     [NUM_WAY-1:0] miss_own;
  reg     [NUM_WAY-1:0] way_line;  // VALID, its line is read out
  reg     [NUM_WAY-1:0] way_marked;  // uncorrectable-seen, the scan may ask for it
  reg     [NUM_WAY-1:0] way_snooped;  // holds the line of the snoop presented now
  reg     [INDEX_W-1:0] mw_index;
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [  REC_W-1:0] mw_rec;  // state and uncorrectable-seen bit are read
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [  WAY_W-1:0] cand_way;
  reg     [INDEX_W-1:0] cand_index;
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [NUM_UPD-1:0] cand_hits;  // the pick reads the yield record, the checkers more
  /* verilator lint_on UNUSEDSIGNAL */
  reg                   cand_ok;
  reg                   miss_ok;
  integer               w;

  always @(*) begin
    for (w = 0; w < NUM_WAY; w = w + 1) begin
      mw_index = {miss_set, w[WAY_W-1:0]};
      mw_rec = way_update(way_rec[mw_index*REC_W+:REC_W], way_hits(upd_valid, upd_index, mw_index),
                          upd_data);
      miss_own[w] = (mw_rec[REC_STATE+:STATE_W] == WS_REACQ)
          && (way_tag[mw_index*TAG_W+:TAG_W] == miss_tag);
      way_line[w] = mw_rec[REC_STATE+:STATE_W] == WS_VALID;
      way_marked[w] = mw_rec[REC_POISON];
      way_snooped[w] = snp_in_set && (way_tag[mw_index*TAG_W+:TAG_W] == snp_tag);
    end
    cand_way = cand_way_reg[miss_set*WAY_W+:WAY_W];
    cand_index = {miss_set, cand_way};
    cand_hits = way_hits(upd_valid, upd_index, cand_index);

    // The scan pointer wins over the pick on a marked line, because the scan's request of
    // this cycle is not known here. The request of the cycle before is a register.
    cand_ok = set_usable[miss_set]
        && !(qrt_valid && (qrt_index == cand_index))
        && !((qscan_index == cand_index) && way_marked[cand_way])
        && !cand_hits[UPD_YIELD]
        && !(snp_taken_reg && (snp_taken_index_reg == cand_index))
        && !way_snooped[cand_way]
        && !(i3_pin && (i3_index == cand_index));
    miss_ok = tr_miss_valid && !tr_miss_new && co_mb_ok && !ca_miss_ack;

    if (miss_own != {NUM_WAY{1'b0}}) begin
      victim_way      = lowest(miss_own);
      victim_line_out = 1'b0;
      victim_take     = miss_ok;
    end else begin
      victim_way      = cand_way;
      victim_line_out = way_line[cand_way];
      victim_take     = miss_ok && cand_ok;
    end
  end

  // REGISTERED ACKNOWLEDGE
  always @(posedge clk) begin
    if (!rst_n) begin
      ca_miss_ack <= 1'b0;
    end else begin
      ca_miss_ack <= victim_take;
    end
  end

  always @(posedge clk) begin
    ca_miss_set  <= miss_set;
    ca_miss_way  <= victim_way;
    ack_line_reg <= tr_miss_line;
    ca_vic_valid <= victim_line_out;
    ca_vic_line  <= {way_tag[cand_index*TAG_W+:TAG_W], miss_set};
  end

endmodule
