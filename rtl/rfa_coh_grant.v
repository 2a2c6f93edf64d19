// Grant channel of the coherence agent: s_hgnt receiver, grant queues and fills.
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

    // MISS BUFFER OF THE BEAT QUEUE HEAD
    output wire [MB_INDEX_W-1:0] beat_slot,
    output wire                  beat_number,
    input  wire                  beat_wait,
    input  wire                  beat_second,
    input  wire                  beat_vic_pend,
    input  wire [`RFA_SET_W-1:0] beat_set,
    input  wire [`RFA_WAY_W-1:0] beat_way,
    output wire                  grant_fill,

    // MISS BUFFER OR WRITEBACK SLOT OF THE MESSAGE QUEUE HEAD
    output wire [MB_INDEX_W-1:0] msg_slot,
    input  wire                  msg_wait,
    input  wire                  msg_park,
    input  wire [    NUM_MB-1:0] wb_sent,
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
    output wire                   head_beat,
    output wire [  `RFA_MB_W-1:0] head_tag
);

  `include "rfa_defs.vh"

  localparam integer BEAT_FIFO_W = RFA_HGNT_W + RFA_HGNT_PAR_W;
  localparam integer MSG_FIFO_W = HOME_TYPE_W + RFA_MB_W + 2;
  localparam integer HGNT_COUNT_W = $clog2(RFA_HGNT_CREDITS + 1);
  localparam integer BEAT_GRAN = RFA_BEAT_W / RFA_GRAN_W;
  localparam integer OWED_W = 2;
  localparam [OWED_W-1:0] OWED_ONE = 1;

  // S_HGNT RECEIVER
  // A flit with a parity error is queued with its slice errors and judged at the head,
  // because a GRANT beat with bad data slices is still used.
  wire                      hgnt_push;
  wire [RFA_HGNT_PAR_W-1:0] hgnt_slice_err;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      hgnt_drop;  // never set, nothing is dropped on arrival
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      hgnt_free;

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
      .rx_free     (hgnt_free)
  );

  // BEAT AND MESSAGE QUEUES
  // GRANT beats and the one-flit messages queue apart, so a RETRY or CREDIT_GRANT never
  // waits behind a GRANT whose victim is not yet read out. The home holds four credits and
  // may spend them on either kind, so both queues have a place for each.
  wire in_grant = (s_hgnt_flit[RFA_HGNT_TYPE_LSB+:HOME_TYPE_W] == RFA_HGNT_GRANT);
  wire beat_push = hgnt_push && in_grant;
  wire msg_push = hgnt_push && !in_grant;
  wire [BEAT_FIFO_W-1:0] beat_head_word;
  wire [MSG_FIFO_W-1:0] msg_head_word;
  wire beat_empty;
  wire msg_empty;
  wire beat_pop;
  wire msg_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire beat_full;  // read by the checker only, the home node holds credits
  wire msg_full;  // read by the checker only
  wire [HGNT_COUNT_W-1:0] beat_count;  // read by the checker only
  wire [HGNT_COUNT_W-1:0] msg_count;  // read by the checker only
  /* verilator lint_on UNUSEDSIGNAL */

  rfa_fifo #(
      .DEPTH(RFA_HGNT_CREDITS),
      .WIDTH(BEAT_FIFO_W)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (beat_push),
      .push_data({hgnt_slice_err, s_hgnt_flit}),
      .pop      (beat_pop),
      .head     (beat_head_word),
      .full     (beat_full),
      .empty    (beat_empty),
      .count    (beat_count)
  );

  rfa_fifo #(
      .DEPTH(RFA_HGNT_CREDITS),
      .WIDTH(MSG_FIFO_W)
  ) u_msg_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(msg_push),
      .push_data({
        |hgnt_slice_err,
        s_hgnt_flit[RFA_HGNT_BEAT_LSB],
        s_hgnt_flit[RFA_HGNT_TAG_LSB+:RFA_MB_W],
        s_hgnt_flit[RFA_HGNT_TYPE_LSB+:HOME_TYPE_W]
      }),
      .pop(msg_pop),
      .head(msg_head_word),
      .full(msg_full),
      .empty(msg_empty),
      .count(msg_count)
  );

  // CREDIT RETURN
  // Both queues can free an entry in one cycle and the receiver returns one credit per
  // cycle, so the second free is passed on later.
  reg  [OWED_W-1:0] free_owed_reg;
  wire [OWED_W-1:0] frees = {1'b0, beat_pop} + {1'b0, msg_pop};
  wire [OWED_W-1:0] frees_due = free_owed_reg + frees;

  assign hgnt_free = (frees_due != {OWED_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      free_owed_reg <= {OWED_W{1'b0}};
    end else begin
      free_owed_reg <= frees_due - (hgnt_free ? OWED_ONE : {OWED_W{1'b0}});
    end
  end

  // BEAT QUEUE HEAD
  // A tag past the last miss buffer, possible only in a build with fewer buffers than the
  // tag field can name, matches no buffer and is logged as unexpected.
  wire [RFA_HGNT_W-1:0] beat_flit = beat_head_word[RFA_HGNT_W-1:0];
  wire [RFA_HGNT_PAR_W-1:0] beat_slice_err = beat_head_word[BEAT_FIFO_W-1:RFA_HGNT_W];
  wire beat_any_err = |beat_slice_err;
  wire beat_hdr_err = beat_slice_err[0];
  wire beat_data_err = |beat_slice_err[RFA_HGNT_PAR_W-1:1];
  wire [RFA_MB_W-1:0] beat_tag = beat_flit[RFA_HGNT_TAG_LSB+:RFA_MB_W];
  wire beat_tag_known = ({{(32 - RFA_MB_W) {1'b0}}, beat_tag} < NUM_MB);
  wire [RFA_BEAT_W-1:0] beat_data = beat_flit[RFA_HGNT_DATA_LSB+:RFA_BEAT_W];
  wire [BEAT_GRAN-1:0] beat_poison = beat_flit[RFA_HGNT_POISON_LSB+:BEAT_GRAN];
  wire beat_valid = !beat_empty;

  assign beat_slot   = beat_tag[MB_INDEX_W-1:0];
  assign beat_number = beat_flit[RFA_HGNT_BEAT_LSB];

  wire grant_expected = beat_tag_known && (beat_number ? beat_second : beat_wait);
  wire grant_take = beat_valid && !beat_hdr_err && grant_expected;

  // The fill of a way waits until its victim has been read out. The next beat loads in the
  // cycle the cache takes the one in the register, because the cache chooses beat 1 for the
  // cycle after it takes beat 0.
  reg  fill_valid_reg;
  wire grant_stall = grant_take && (beat_vic_pend || (fill_valid_reg && !ca_fill_ready));
  assign grant_fill = grant_take && !grant_stall;
  assign beat_pop   = beat_valid && !grant_stall;

  // GRANT BEATS QUEUED PER BUFFER
  // A RETRY or CREDIT_GRANT that arrives while a GRANT beat of its buffer waits in the beat
  // queue is dropped as unexpected, so the outcome follows the order of arrival. A WB_ACK
  // names a writeback slot and is not held to this.
  localparam integer QUEUED_W = $clog2(RFA_HGNT_CREDITS + 1);
  localparam [QUEUED_W-1:0] QUEUED_ONE = 1;

  wire [RFA_MB_W-1:0] in_tag = s_hgnt_flit[RFA_HGNT_TAG_LSB+:RFA_MB_W];
  reg [QUEUED_W-1:0] queued_reg[0:NUM_MB-1];

  always @(posedge clk) begin : p_queued
    integer i;
    for (i = 0; i < NUM_MB; i = i + 1) begin
      if (!rst_n) begin
        queued_reg[i] <= {QUEUED_W{1'b0}};
      end else begin
        queued_reg[i] <= queued_reg[i]
            + ((beat_push && (in_tag == i[RFA_MB_W-1:0])) ? QUEUED_ONE : {QUEUED_W{1'b0}})
            - ((beat_pop && (beat_tag == i[RFA_MB_W-1:0])) ? QUEUED_ONE : {QUEUED_W{1'b0}});
      end
    end
  end

  // MESSAGE QUEUE HEAD
  // A message never waits.
  wire [HOME_TYPE_W-1:0] msg_type = msg_head_word[HOME_TYPE_W-1:0];
  wire [RFA_MB_W-1:0] msg_tag = msg_head_word[HOME_TYPE_W+:RFA_MB_W];
  wire msg_beat = msg_head_word[HOME_TYPE_W+RFA_MB_W];
  wire msg_any_err = msg_head_word[MSG_FIFO_W-1];
  wire msg_tag_known = ({{(32 - RFA_MB_W) {1'b0}}, msg_tag} < NUM_MB);
  wire msg_good = msg_pop && !msg_any_err && msg_tag_known;
  wire msg_after_grant = (queued_reg[msg_slot] != {QUEUED_W{1'b0}});

  assign msg_slot = msg_tag[MB_INDEX_W-1:0];
  assign msg_pop = !msg_empty;

  assign retry_take = msg_good && (msg_type == RFA_HGNT_RETRY) && msg_wait && !msg_after_grant;
  assign credit_take = msg_good && (msg_type == RFA_HGNT_CREDIT) && msg_park && !msg_after_grant;
  assign wb_ack_take = msg_good && (msg_type == RFA_HGNT_WB_ACK) && wb_sent[msg_slot];

  // ERRORS
  // A GRANT beat with bad data slices is still used, with every granule poisoned. Every
  // other parity error drops the flit. When both queues drop a flit in one cycle, both
  // raise the error and the beat queue's is logged.
  wire beat_par_err = beat_pop && beat_any_err;
  wire beat_unexpected = beat_pop && !beat_any_err && !grant_fill;
  wire msg_par_err = msg_pop && msg_any_err;
  wire msg_unexpected = msg_pop && !msg_any_err && !retry_take && !credit_take && !wb_ack_take;
  wire beat_err = beat_par_err || beat_unexpected;

  assign head_par_err    = beat_err ? beat_par_err : msg_par_err;
  assign head_unexpected = beat_err ? beat_unexpected : msg_unexpected;
  assign head_type       = beat_err ? RFA_HGNT_GRANT : msg_type;
  assign head_beat       = beat_err ? beat_number : msg_beat;
  assign head_tag        = beat_err ? beat_tag : msg_tag;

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
      fill_set_reg    <= beat_set;
      fill_way_reg    <= beat_way;
      fill_beat_reg   <= beat_number;
      fill_data_reg   <= beat_data;
      fill_poison_reg <= beat_poison | {BEAT_GRAN{beat_data_err}};
      fill_mb_reg     <= beat_slot;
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
