// Grant channel of the coherence agent: s_hgnt receiver, grant queue and fills.
`include "rfa_widths.vh"
module rfa_coh_grant #(
    parameter integer NUM_MB      = `RFA_NUM_MB,
    parameter integer MB_INDEX_W  = (NUM_MB > 1) ? $clog2(NUM_MB) : 1,
    parameter integer HOME_TYPE_W = `RFA_HOME_TYPE_W
) (
    input wire clk,
    input wire rst_n,

    // GRANTS FROM THE HOME NODE
    input  wire                       s_hgnt_valid,
    input  wire [    `RFA_HGNT_W-1:0] s_hgnt_flit,
    input  wire [`RFA_HGNT_PAR_W-1:0] s_hgnt_par,
    output wire                       s_hgnt_credit,

    // MISS BUFFER OF THE HEAD
    output wire [MB_INDEX_W-1:0] head_slot,
    output wire                  head_beat,
    input  wire                  head_wait,
    input  wire                  head_beat1,
    input  wire                  head_park,
    input  wire                  head_vic_pend,
    input  wire [`RFA_SET_W-1:0] head_set,
    input  wire [`RFA_WAY_W-1:0] head_way,
    input  wire [    NUM_MB-1:0] wb_sent,
    output wire                  grant_fill,
    output wire                  retry_take,
    output wire                  credit_take,
    output wire                  wb_ack_take,

    // FILLS
    output wire                               co_fill_valid,
    output wire [             `RFA_SET_W-1:0] co_fill_set,
    output wire [             `RFA_WAY_W-1:0] co_fill_way,
    output wire                               co_fill_beat,
    output wire [            `RFA_BEAT_W-1:0] co_fill_data,
    output wire [`RFA_BEAT_W/`RFA_GRAN_W-1:0] co_fill_poison,
    input  wire                               ca_fill_ready,
    output wire                               fill_done,
    output wire [             MB_INDEX_W-1:0] fill_slot,

    // ERRORS
    output wire                   head_par_err,
    output wire                   head_unexpected,
    output wire [HOME_TYPE_W-1:0] head_type,
    output wire [  `RFA_MB_W-1:0] head_tag
);

  `include "rfa_defs.vh"

  localparam integer HGNT_FIFO_W = RFA_HGNT_W + RFA_HGNT_PAR_W;
  localparam integer HGNT_COUNT_W = $clog2(RFA_HGNT_CREDITS + 1);
  localparam integer BEAT_GRAN = RFA_BEAT_W / RFA_GRAN_W;

  // S_HGNT RECEIVER AND INPUT QUEUE
  // A flit with a parity error is queued with its slice errors and judged at the head,
  // because a GRANT beat with bad data slices is still used.
  wire                      hgnt_push;
  wire [RFA_HGNT_PAR_W-1:0] hgnt_slice_err;
  wire [   HGNT_FIFO_W-1:0] hgnt_head;
  wire                      hgnt_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      hgnt_drop;  // never set, nothing is dropped on arrival
  wire                      hgnt_full;  // read by the checker only, the home node holds credits
  wire [  HGNT_COUNT_W-1:0] hgnt_count;  // not needed, the home node keeps the credit count
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      hgnt_pop;

  rfa_link_rx #(
      .FLIT_W      (RFA_HGNT_W),
      .CREDITS     (RFA_HGNT_CREDITS),
      .DROP_BAD    (0),
      .DROP_CREDIT (0),
      .KEEP_BALANCE(0)
  ) u_hgnt_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_hgnt_valid),
      .s_flit      (s_hgnt_flit),
      .s_par       (s_hgnt_par),
      .s_credit    (s_hgnt_credit),
      .rx_valid    (hgnt_push),
      .rx_slice_err(hgnt_slice_err),
      .rx_drop     (hgnt_drop),
      .rx_free     (hgnt_pop)
  );

  rfa_fifo #(
      .DEPTH(RFA_HGNT_CREDITS),
      .WIDTH(HGNT_FIFO_W)
  ) u_hgnt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (hgnt_push),
      .push_data({hgnt_slice_err, s_hgnt_flit}),
      .pop      (hgnt_pop),
      .head     (hgnt_head),
      .full     (hgnt_full),
      .empty    (hgnt_empty),
      .count    (hgnt_count)
  );

  wire [RFA_HGNT_W-1:0] head_flit = hgnt_head[RFA_HGNT_W-1:0];
  wire [RFA_HGNT_PAR_W-1:0] head_slice_err = hgnt_head[HGNT_FIFO_W-1:RFA_HGNT_W];
  wire head_any_err = |head_slice_err;

  // GRANT CHANNEL HEAD
  // A tag past the last miss buffer, possible only in a build with fewer buffers than the
  // tag field can name, matches no buffer and is logged as unexpected.
  assign head_type = head_flit[RFA_HGNT_TYPE_LSB+:HOME_TYPE_W];
  assign head_tag  = head_flit[RFA_HGNT_TAG_LSB+:RFA_MB_W];
  assign head_slot = head_tag[MB_INDEX_W-1:0];
  wire head_tag_known = ({{(32 - RFA_MB_W) {1'b0}}, head_tag} < NUM_MB);
  assign head_beat = head_flit[RFA_HGNT_BEAT_LSB];
  wire [RFA_BEAT_W-1:0] head_data = head_flit[RFA_HGNT_DATA_LSB+:RFA_BEAT_W];
  wire [BEAT_GRAN-1:0] head_poison = head_flit[RFA_HGNT_POISON_LSB+:BEAT_GRAN];
  wire head_hdr_err = head_slice_err[0];
  wire head_data_err = |head_slice_err[RFA_HGNT_PAR_W-1:1];
  wire head_valid = !hgnt_empty;

  wire head_is_grant = (head_type == RFA_HGNT_GRANT);
  wire grant_expected = head_tag_known && (head_beat ? head_beat1 : head_wait);
  wire grant_take = head_valid && !head_hdr_err && head_is_grant && grant_expected;

  // The fill of a way waits until its victim has been read out. The next beat loads in the
  // cycle the cache takes the one in the register, because the cache chooses beat 1 for the
  // cycle after it takes beat 0.
  reg fill_valid_reg;
  wire grant_stall = grant_take && (head_vic_pend || (fill_valid_reg && !ca_fill_ready));
  assign grant_fill = grant_take && !grant_stall;
  assign hgnt_pop = head_valid && !grant_stall;

  assign retry_take = hgnt_pop && !head_any_err && (head_type == RFA_HGNT_RETRY)
                   && head_tag_known && head_wait;
  assign credit_take = hgnt_pop && !head_any_err && (head_type == RFA_HGNT_CREDIT)
                    && head_tag_known && head_park;
  assign wb_ack_take = hgnt_pop && !head_any_err && (head_type == RFA_HGNT_WB_ACK)
                    && head_tag_known && wb_sent[head_slot];

  // A GRANT beat with bad data slices is still used, with every granule poisoned. Every
  // other parity error drops the flit.
  assign head_par_err = hgnt_pop && head_any_err;
  assign head_unexpected = hgnt_pop && !head_any_err && !grant_fill && !retry_take
                        && !credit_take && !wb_ack_take;

  // FILLS
  reg [RFA_SET_W-1:0] fill_set_reg;
  reg [RFA_WAY_W-1:0] fill_way_reg;
  reg fill_beat_reg;
  reg [RFA_BEAT_W-1:0] fill_data_reg;
  reg [BEAT_GRAN-1:0] fill_poison_reg;
  reg [MB_INDEX_W-1:0] fill_mb_reg;
  assign fill_done = fill_valid_reg && ca_fill_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg <= 1'b0;
    end else if (grant_fill) begin
      fill_valid_reg <= 1'b1;
    end else if (fill_done) begin
      fill_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (grant_fill) begin
      fill_set_reg    <= head_set;
      fill_way_reg    <= head_way;
      fill_beat_reg   <= head_beat;
      fill_data_reg   <= head_data;
      fill_poison_reg <= head_poison | {BEAT_GRAN{head_data_err}};
      fill_mb_reg     <= head_slot;
    end
  end

  assign co_fill_valid  = fill_valid_reg;
  assign co_fill_set    = fill_set_reg;
  assign co_fill_way    = fill_way_reg;
  assign co_fill_beat   = fill_beat_reg;
  assign co_fill_data   = fill_data_reg;
  assign co_fill_poison = fill_poison_reg;
  assign fill_slot      = fill_mb_reg;

endmodule
