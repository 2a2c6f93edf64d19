// Set-pressure yields and the quarantine scan of the tag stage.
`include "rfa_widths.vh"

module rfa_cache_yield #(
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

    // REGISTERED WAY RECORDS AND UPDATE RECORDS
    input wire [NUM_WAYS_ALL*REC_WIDTH-1:0] way_rec,
    input wire [NUM_WAYS_ALL*TAG_W-1:0] way_tag,
    input wire [`RFA_TAG_UPD_NUM-1:0] upd_valid,
    input wire [`RFA_TAG_UPD_NUM*INDEX_W-1:0] upd_index,
    input wire [`RFA_TAG_UPD_DATA_W-1:0] upd_data,
    input wire [NUM_SET-1:0] set_usable,
    input wire [NUM_WAYS_ALL-1:0] er_quarantine,

    // DECISIONS OF THIS CYCLE BEFORE THE VICTIM PICK
    input wire lk_pin,
    input wire [INDEX_W-1:0] lk_pin_index,
    input wire snp_state_write,  // always to HELD or SNOOPED
    input wire [INDEX_W-1:0] snp_index,

    // SET PRESSURE
    input  wire              tr_press_valid,
    input  wire [ SET_W-1:0] tr_press_set,
    input  wire [ WAY_W-1:0] tr_press_way,
    output wire              ca_yld_valid,
    output wire [ SET_W-1:0] ca_yld_set,
    output wire [ WAY_W-1:0] ca_yld_way,
    output reg  [LINE_W-1:0] ca_yld_line,
    input  wire              co_yld_ready,

    // QUARANTINE
    output wire               ca_qrt_valid,
    output wire [  SET_W-1:0] ca_qrt_set,
    output wire [  WAY_W-1:0] ca_qrt_way,
    output wire               qrt_ask,       // request of this cycle, for the usable flags
    output wire [INDEX_W-1:0] qscan_index
);

  `include "rfa_cache_way.vh"

  // SIZES
  localparam integer COUNT_W = WAY_W + 1;

  // A way read from its registers with this cycle's update records applied
  function automatic [REC_W-1:0] rec_of;
    input [NUM_WAYS_ALL*REC_W-1:0] records;
    input [NUM_UPD-1:0] valid;
    input [NUM_UPD*INDEX_W-1:0] indices;
    input [UPD_DATA_W-1:0] data;
    input [INDEX_W-1:0] way_index;
    begin
      rec_of =
          way_update(records[way_index*REC_W+:REC_W], way_hits(valid, indices, way_index), data);
    end
  endfunction

  // SET PRESSURE YIELD
  // The tracker names the way of the set's oldest chain. One yield is open at a time, and
  // a set with a way under a snoop hold or read-out waits for it.
  wire    [INDEX_W-1:0] press_index = {tr_press_set, tr_press_way};
  reg     [NUM_WAY-1:0] press_busy;
  reg     [  REC_W-1:0] pw_rec;
  reg     [  REC_W-1:0] press_rec;
  reg                   press_valid;
  integer               pw;
  always @(*) begin
    for (pw = 0; pw < NUM_WAY; pw = pw + 1) begin
      pw_rec = rec_of(way_rec, upd_valid, upd_index, upd_data, {tr_press_set, pw[WAY_W-1:0]});
      press_busy[pw] = pw_rec[REC_YIELD] || (pw_rec[REC_STATE+:STATE_W] == WS_HELD)
          || (pw_rec[REC_STATE+:STATE_W] == WS_SNOOPED);
    end
    press_rec = rec_of(way_rec, upd_valid, upd_index, upd_data, press_index);
    press_valid = tr_press_valid && !set_usable[tr_press_set]
        && (press_rec[REC_STATE+:STATE_W] == WS_VALID) && press_rec[REC_CHAIN]
        && !press_rec[REC_FILL] && !press_rec[REC_SCRUB] && (press_busy == {NUM_WAY{1'b0}});
  end

  // QUARANTINE SCAN
  // The scan walks one way per cycle. The request of the last cycle is counted as
  // quarantined, because rfa_err shows it in er_quarantine only a cycle later.
  reg     [INDEX_W-1:0] qscan_reg;
  wire    [  SET_W-1:0] qscan_set = qscan_reg[INDEX_W-1:WAY_W];
  reg     [INDEX_W-1:0] qrt_index_reg;
  reg                   qrt_valid_reg;
  reg     [COUNT_W-1:0] qscan_usable;
  reg     [  REC_W-1:0] qscan_rec;
  reg                   qrt_request;
  reg                   qrt_evict;
  reg                   qrt_open;
  integer               qw;
  always @(*) begin
    qscan_rec = rec_of(way_rec, upd_valid, upd_index, upd_data, qscan_reg);
    qscan_usable = {COUNT_W{1'b0}};
    for (qw = 0; qw < NUM_WAY; qw = qw + 1) begin
      qrt_open = qrt_valid_reg && (qrt_index_reg == {qscan_set, qw[WAY_W-1:0]});
      qscan_usable = qscan_usable
          + {{WAY_W{1'b0}}, !er_quarantine[{qscan_set, qw[WAY_W-1:0]}] && !qrt_open};
    end
    qrt_request = qscan_rec[REC_POISON] && !er_quarantine[qscan_reg]
        && (qscan_rec[REC_STATE+:STATE_W] == WS_VALID) && !qscan_rec[REC_CHAIN]
        && !qscan_rec[REC_SCRUB] && (qscan_usable > {{WAY_W{1'b0}}, 1'b1});
    qrt_evict = er_quarantine[qscan_reg] && (qscan_rec[REC_STATE+:STATE_W] == WS_VALID)
        && !qscan_rec[REC_CHAIN] && !qscan_rec[REC_SCRUB] && !qscan_rec[REC_YIELD];
  end

  reg yield_valid_reg;
  reg yield_evict_reg;
  reg [SET_W-1:0] yield_set_reg;
  reg [WAY_W-1:0] yield_way_reg;

  // A waiting yield is dropped when its way leaves VALID (a snoop made it HELD or
  // SNOOPED), takes a scrub pin, or loses the chain pin of a pressure yield. The keep flag
  // is registered from the next state of the way that the yield names in the next cycle,
  // so that ca_yld_valid leaves registers. It misses the update records of that cycle,
  // which only lets a yield be taken on a way whose chain has just ended or whose scrub has
  // just started. The take then empties an idle line, or its read-out waits for the scrub.
  // The flag also leaves out the victim pick of its cycle, which would otherwise run the
  // pick's whole path into it. No pick takes a way whose flag is loaded as kept: a pressure
  // yield's way holds a chain pin, an eviction yield's way is quarantined and VALID, and the
  // pick takes a quarantined way only as the REACQ way of its own line (a_keep_not_on_pick).
  wire [INDEX_W-1:0] yield_index = {yield_set_reg, yield_way_reg};
  wire load_press = !yield_valid_reg && press_valid;
  wire load_evict = !yield_valid_reg && !press_valid && qrt_evict;

  // Each of the three ways is read on its own and the load only selects the result, so
  // that the scan's record read does not run into the select. The flag reads the way's own
  // registers with the records, the lookup pin and the snoop match applied. Selected from
  // the next state of all ways, it had the snoop match ahead of a 256-to-1 select. A snoop
  // match writes only HELD or SNOOPED, so it always clears the flag.
  function automatic keep_of;
    input [INDEX_W-1:0] way_index;
    input evict;
    reg [REC_W-1:0] current;
    reg pinned_now;
    reg snooped_now;
    begin
      current = rec_of(way_rec, upd_valid, upd_index, upd_data, way_index);
      pinned_now = current[REC_CHAIN] || (lk_pin && (lk_pin_index == way_index));
      snooped_now = snp_state_write && (snp_index == way_index);
      keep_of = (current[REC_STATE+:STATE_W] == WS_VALID) && !snooped_now
          && !current[REC_FILL] && !current[REC_SCRUB] && !current[REC_YIELD]
          && (pinned_now || evict);
    end
  endfunction

  wire keep_press = keep_of(press_index, 1'b0);
  wire keep_scan = keep_of(qscan_reg, 1'b1);
  wire keep_open = keep_of(yield_index, yield_evict_reg);
  wire keep_next = load_press ? keep_press : (load_evict ? keep_scan : keep_open);
  reg  yield_keep_reg;

  assign ca_yld_valid = yield_valid_reg && yield_keep_reg;
  assign ca_yld_set   = yield_set_reg;
  assign ca_yld_way   = yield_way_reg;
  assign ca_qrt_valid = qrt_valid_reg;
  assign ca_qrt_set   = qrt_index_reg[INDEX_W-1:WAY_W];
  assign ca_qrt_way   = qrt_index_reg[WAY_W-1:0];

  assign qrt_ask      = qrt_request;
  assign qscan_index  = qscan_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      yield_valid_reg <= 1'b0;
      yield_keep_reg  <= 1'b0;
      yield_evict_reg <= 1'b0;
      yield_set_reg   <= {SET_W{1'b0}};
      yield_way_reg   <= {WAY_W{1'b0}};
      qrt_valid_reg   <= 1'b0;
      qrt_index_reg   <= {INDEX_W{1'b0}};
      qscan_reg       <= {INDEX_W{1'b0}};
    end else begin
      qrt_valid_reg  <= 1'b0;
      yield_keep_reg <= keep_next;
      if (yield_valid_reg) begin
        if (co_yld_ready || !yield_keep_reg) begin
          yield_valid_reg <= 1'b0;
        end
      end else if (press_valid) begin
        yield_valid_reg <= 1'b1;
        yield_evict_reg <= 1'b0;
        yield_set_reg   <= tr_press_set;
        yield_way_reg   <= tr_press_way;
        ca_yld_line     <= {way_tag[press_index*TAG_W+:TAG_W], tr_press_set};
      end else if (qrt_evict) begin
        yield_valid_reg <= 1'b1;
        yield_evict_reg <= 1'b1;
        yield_set_reg   <= qscan_set;
        yield_way_reg   <= qscan_reg[WAY_W-1:0];
        ca_yld_line     <= {way_tag[qscan_reg*TAG_W+:TAG_W], qscan_set};
      end

      // The scan holds on a way that waits for the yield port.
      if (qrt_request) begin
        qrt_valid_reg <= 1'b1;
        qrt_index_reg <= qscan_reg;
      end
      if (!(qrt_evict && (yield_valid_reg || press_valid))) begin
        qscan_reg <= qscan_reg + {{(INDEX_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

endmodule
