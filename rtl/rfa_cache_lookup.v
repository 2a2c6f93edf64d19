// Lookup records of the tag stage, from the tag compare in I1 to the registered result in I3.
`include "rfa_widths.vh"

module rfa_cache_lookup #(
    parameter integer NUM_SET = `RFA_NUM_SET,
    parameter integer NUM_WAY = `RFA_NUM_WAY,
    parameter integer SET_W = $clog2(NUM_SET),
    parameter integer WAY_W = $clog2(NUM_WAY),
    parameter integer INDEX_W = SET_W + WAY_W,
    parameter integer NUM_WAYS_ALL = NUM_SET * NUM_WAY,
    parameter integer LINE_W = `RFA_LINE_W,
    parameter integer TAG_W = LINE_W - SET_W,
    parameter integer STATE_W = 3,  // way state encoding
    parameter integer REC_WIDTH = 12  // bits of one way record
) (
    input wire clk,
    input wire rst_n,

    // I1
    input wire              lk_valid,
    input wire [LINE_W-1:0] lk_line,

    // REGISTERED WAY RECORDS AND UPDATE RECORDS
    input wire [NUM_WAYS_ALL*REC_WIDTH-1:0] way_rec,
    input wire [NUM_WAYS_ALL*TAG_W-1:0] way_tag,
    input wire [`RFA_TAG_UPD_NUM-1:0] upd_valid,
    input wire [`RFA_TAG_UPD_NUM*INDEX_W-1:0] upd_index,
    input wire [`RFA_TAG_UPD_DATA_W-1:0] upd_data,

    // SNOOP MATCH OF THIS CYCLE
    input wire               snp_state_write,
    input wire [STATE_W-1:0] snp_state,
    input wire [INDEX_W-1:0] snp_index,

    // VICTIM PICK OF THIS CYCLE AND ACKNOWLEDGE OF THE CYCLE BEFORE
    input wire              victim_take,
    input wire [ WAY_W-1:0] victim_way,
    input wire [LINE_W-1:0] tr_miss_line,
    input wire              ack_valid,
    input wire [ SET_W-1:0] ack_set,
    input wire [ WAY_W-1:0] ack_way,
    input wire [LINE_W-1:0] ack_line,

    // I2 RECORD
    output reg                i2_valid_reg,
    output reg                i2_hit_reg,
    output wire [INDEX_W-1:0] i2_index,

    // I3 RECORD
    output reg               i3_valid_reg,
    output reg               ca_lk_hit,
    output reg [  SET_W-1:0] ca_lk_set,
    output reg [  WAY_W-1:0] ca_lk_way,
    output reg [STATE_W-1:0] ca_lk_state
);

  `include "rfa_cache_way.vh"

  // I1 TAG COMPARE
  wire    [  SET_W-1:0] lk_set = lk_line[SET_W-1:0];
  wire    [  TAG_W-1:0] lk_tag = lk_line[LINE_W-1:SET_W];
  reg     [NUM_WAY-1:0] lk_match;
  reg     [INDEX_W-1:0] lw_index;
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [  REC_W-1:0] lw_rec;  // only the state is read
  /* verilator lint_on UNUSEDSIGNAL */
  integer               lw;

  always @(*) begin
    for (lw = 0; lw < NUM_WAY; lw = lw + 1) begin
      lw_index = {lk_set, lw[WAY_W-1:0]};
      lw_rec = way_update(way_rec[lw_index*REC_W+:REC_W], way_hits(upd_valid, upd_index, lw_index),
                          upd_data);
      lk_match[lw] = (lw_rec[REC_STATE+:STATE_W] != WS_INV)
          && (way_tag[lw_index*TAG_W+:TAG_W] == lk_tag);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      i2_valid_reg <= 1'b0;
    end else begin
      i2_valid_reg <= lk_valid;
    end
  end

  reg [ WAY_W-1:0] i2_way_reg;
  reg [LINE_W-1:0] i2_line_reg;

  always @(posedge clk) begin
    i2_hit_reg  <= lk_match != {NUM_WAY{1'b0}};
    i2_way_reg  <= lowest(lk_match);
    i2_line_reg <= lk_line;
  end

  // I2 RECORD
  // The record takes the next state of its way, which holds the update records and the
  // decisions of I2. A victim pick of I1 does not look at the lookup and wins over it, and
  // an acknowledge of I1 or I2 for the record's own line gives it that way.
  wire [SET_W-1:0] i2_set = i2_line_reg[SET_W-1:0];
  assign i2_index = {i2_set, i2_way_reg};
  wire ack_own_line = ack_valid && (ack_set == i2_set) && (ack_line == i2_line_reg);
  wire ack_took_way = ack_valid && ({ack_set, ack_way} == {i2_set, i2_way_reg});
  wire victim_own_line = victim_take && (tr_miss_line == i2_line_reg);
  wire victim_took_way = victim_take && (tr_miss_line[SET_W-1:0] == i2_set)
       && (victim_way == i2_way_reg);
  wire [WAY_W-1:0] kept_way = ack_own_line ? ack_way : i2_way_reg;
  wire kept_hit = ack_own_line || (i2_hit_reg && !ack_took_way && !victim_took_way);
  wire [INDEX_W-1:0] kept_index = {i2_set, kept_way};

  // NEXT STATE OF THE KEPT WAY
  // The way is read from its registers and takes the records and decisions of I2 in the
  // order of the next-state logic. Taking it from the next state of all ways put the
  // snoop match and the victim pick ahead of a 256-to-1 select.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REC_W-1:0] kept_rec = way_update(  // only the state is read
      way_rec[kept_index*REC_W+:REC_W], way_hits(upd_valid, upd_index, kept_index), upd_data
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire kept_snooped = snp_index == kept_index;
  wire kept_victim = victim_take && (tr_miss_line[SET_W-1:0] == i2_set) && (victim_way == kept_way);
  reg [STATE_W-1:0] kept_state;

  always @(*) begin
    kept_state = kept_rec[REC_STATE+:STATE_W];
    if (snp_state_write && kept_snooped) begin
      kept_state = snp_state;
    end
    if (kept_victim) begin
      kept_state = WS_PEND;
    end
  end

  // I3 RECORD
  reg i3_hit_next;
  reg [WAY_W-1:0] i3_way_next;
  reg [STATE_W-1:0] i3_state_next;

  always @(*) begin
    i3_hit_next   = kept_hit && (kept_state != WS_INV);
    i3_way_next   = kept_way;
    i3_state_next = kept_state;
    if (victim_own_line) begin
      i3_hit_next   = 1'b1;
      i3_way_next   = victim_way;
      i3_state_next = WS_PEND;
    end
    if (!i3_hit_next) begin
      i3_state_next = WS_INV;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      i3_valid_reg <= 1'b0;
      ca_lk_hit    <= 1'b0;
    end else begin
      i3_valid_reg <= i2_valid_reg;
      ca_lk_hit    <= i2_valid_reg && i3_hit_next;
    end
  end

  always @(posedge clk) begin
    ca_lk_set   <= i2_set;
    ca_lk_way   <= i3_way_next;
    ca_lk_state <= i3_state_next;
  end

endmodule
