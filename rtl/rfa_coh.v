// Coherence agent: miss buffers, writebacks, grants, snoops, holds and timeouts.
`include "rfa_widths.vh"
module rfa_coh #(
    parameter integer HREQ_CREDITS   = `RFA_HREQ_CREDITS,
    parameter integer SNPRSP_CREDITS = `RFA_SNPRSP_CREDITS,
    parameter integer NUM_MB         = `RFA_NUM_MB,
    parameter integer NUM_SNP_SLOT   = `RFA_NUM_SNP_SLOT,
    parameter integer TIMEOUT_W      = `RFA_MISS_TIMEOUT_W,
    parameter integer SNOOP_KIND_W   = `RFA_SNOOP_KIND_W,
    parameter integer HOME_TYPE_W    = `RFA_HOME_TYPE_W
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [TIMEOUT_W-1:0] cfg_miss_timeout,

    // REQUESTS TO THE HOME NODE
    output wire                       m_hreq_valid,
    output wire [    `RFA_HREQ_W-1:0] m_hreq_flit,
    output wire [`RFA_HREQ_PAR_W-1:0] m_hreq_par,
    input  wire                       m_hreq_credit,

    // GRANTS FROM THE HOME NODE
    input  wire                       s_hgnt_valid,
    input  wire [    `RFA_HGNT_W-1:0] s_hgnt_flit,
    input  wire [`RFA_HGNT_PAR_W-1:0] s_hgnt_par,
    output wire                       s_hgnt_credit,

    // SNOOPS FROM THE HOME NODE
    input  wire                      s_snp_valid,
    input  wire [    `RFA_SNP_W-1:0] s_snp_flit,
    input  wire [`RFA_SNP_PAR_W-1:0] s_snp_par,
    output wire                      s_snp_credit,

    // SNOOP RESPONSES TO THE HOME NODE
    output wire                         m_snprsp_valid,
    output wire [    `RFA_SNPRSP_W-1:0] m_snprsp_flit,
    output wire [`RFA_SNPRSP_PAR_W-1:0] m_snprsp_par,
    input  wire                         m_snprsp_credit,

    // MISSES
    input  wire [`RFA_LINE_W-1:0] tr_miss_line,
    output wire                   co_mb_ok,
    input  wire                   ca_mb_alloc,
    input  wire [ `RFA_SET_W-1:0] ca_mb_set,
    input  wire [ `RFA_WAY_W-1:0] ca_mb_way,
    input  wire [`RFA_LINE_W-1:0] ca_mb_line,
    input  wire                   ca_vic_valid,
    input  wire [`RFA_LINE_W-1:0] ca_vic_line,

    // FILLS
    output wire                               co_fill_valid,
    output wire [             `RFA_SET_W-1:0] co_fill_set,
    output wire [             `RFA_WAY_W-1:0] co_fill_way,
    output wire                               co_fill_beat,
    output wire [            `RFA_BEAT_W-1:0] co_fill_data,
    output wire [`RFA_BEAT_W/`RFA_GRAN_W-1:0] co_fill_poison,
    input  wire                               ca_fill_ready,

    // READ-OUTS
    output wire                         co_rdo_valid,
    output wire [       `RFA_SET_W-1:0] co_rdo_set,
    output wire [       `RFA_WAY_W-1:0] co_rdo_way,
    output wire [          `RFA_MB_W:0] co_rdo_dest,        // {snoop, slot}
    output wire                         co_rdo_lose,        // snoop or yield, the way leaves VALID
    input  wire                         ca_rdo_ready,
    input  wire                         ca_rdo_data_valid,
    input  wire [          `RFA_MB_W:0] ca_rdo_dest,
    input  wire [`RFA_LINE_BYTES*8-1:0] ca_rdo_data,
    input  wire [    `RFA_NUM_BANK-1:0] ca_rdo_poison,
    input  wire                         ca_rdo_dirty,

    // SNOOP LOOKUP
    output wire                    co_snp_valid,
    output wire [ `RFA_LINE_W-1:0] co_snp_line,
    input  wire [SNOOP_KIND_W-1:0] ca_snp_kind,
    input  wire [  `RFA_SET_W-1:0] ca_snp_set,
    input  wire [  `RFA_WAY_W-1:0] ca_snp_way,

    // SET-PRESSURE YIELD
    input  wire                   ca_yld_valid,
    input  wire [ `RFA_SET_W-1:0] ca_yld_set,
    input  wire [ `RFA_WAY_W-1:0] ca_yld_way,
    input  wire [`RFA_LINE_W-1:0] ca_yld_line,
    output wire                   co_yld_ready,

    // HOLDS AND TIMEOUTS TO THE TRACKER
    output wire                  co_hold_valid,
    output wire [`RFA_SET_W-1:0] co_hold_set,
    output wire [`RFA_WAY_W-1:0] co_hold_way,
    input  wire                  tr_hold_done_valid,
    input  wire [`RFA_SET_W-1:0] tr_hold_done_set,
    input  wire [`RFA_WAY_W-1:0] tr_hold_done_way,
    output wire                  co_tmo_valid,
    output wire [`RFA_SET_W-1:0] co_tmo_set,
    output wire [`RFA_WAY_W-1:0] co_tmo_way,

    // ERRORS
    output wire                       co_tmo,
    output wire                       co_home_err,
    output wire                       co_home_err_chan,
    output wire                       co_home_err_kind,
    output wire [    HOME_TYPE_W-1:0] co_home_err_type,
    output wire                       co_home_err_beat,
    output wire [  `RFA_SNP_ID_W-1:0] co_home_err_id,
    output wire                       co_ce,
    output wire                       co_ue,
    output wire [`RFA_WB_CHECK_W-1:0] co_err_syndrome,
    output wire [        `RFA_MB_W:0] co_err_row
);

  `include "rfa_defs.vh"

  localparam integer MB_INDEX_W = (NUM_MB > 1) ? $clog2(NUM_MB) : 1;
  localparam integer HGNT_FIFO_W = RFA_HGNT_W + RFA_HGNT_PAR_W;
  localparam integer HGNT_COUNT_W = $clog2(RFA_HGNT_CREDITS + 1);
  localparam integer BEAT_GRAN = RFA_BEAT_W / RFA_GRAN_W;
  localparam integer SET_WAY_W = RFA_SET_W + RFA_WAY_W;
  localparam integer SNP_SLOT_W = $clog2(NUM_SNP_SLOT);
  localparam integer RDO_DEST_W = RFA_MB_W + 1;
  localparam integer RDO_SNOOP_BIT = RFA_MB_W;
  localparam integer WB_ROW_W = RFA_WB_DATA_W + RFA_WB_CHECK_W;
  localparam integer WB_ADDR_W = MB_INDEX_W + 1;
  localparam [NUM_MB-1:0] MB_ONE = 1;
  localparam [NUM_SNP_SLOT-1:0] SNP_ONE = 1;

  // HOME ERROR LOG FIELDS
  localparam KIND_PARITY = 1'b0;
  localparam KIND_UNEXPECTED = 1'b1;

  function [MB_INDEX_W-1:0] lowest_mb;
    input [NUM_MB-1:0] vector;
    integer k;
    begin
      lowest_mb = {MB_INDEX_W{1'b0}};
      for (k = NUM_MB - 1; k >= 0; k = k - 1) begin
        if (vector[k]) lowest_mb = k[MB_INDEX_W-1:0];
      end
    end
  endfunction

  function [SNP_SLOT_W-1:0] lowest_snp;
    input [NUM_SNP_SLOT-1:0] vector;
    integer k;
    begin
      lowest_snp = {SNP_SLOT_W{1'b0}};
      for (k = NUM_SNP_SLOT - 1; k >= 0; k = k - 1) begin
        if (vector[k]) lowest_snp = k[SNP_SLOT_W-1:0];
      end
    end
  endfunction

  // Round-robin pick, starting after the slot served last.
  function [SNP_SLOT_W-1:0] next_snp;
    input [NUM_SNP_SLOT-1:0] vector;
    input [SNP_SLOT_W-1:0] last;
    reg [NUM_SNP_SLOT-1:0] after;
    integer k;
    begin
      for (k = 0; k < NUM_SNP_SLOT; k = k + 1) begin
        after[k] = vector[k] && (k[SNP_SLOT_W-1:0] > last);
      end
      next_snp = (|after) ? lowest_snp(after) : lowest_snp(vector);
    end
  endfunction

  // WRITEBACK SLOT STATUS
  wire [                NUM_MB-1:0] wb_free;
  wire [                NUM_MB-1:0] wb_sent;
  wire [                NUM_MB-1:0] wb_filled;
  wire [                NUM_MB-1:0] wb_dirty;
  wire                              miss_line_busy;
  wire                              snp_wb_hit;
  wire [            MB_INDEX_W-1:0] snp_wb_slot;

  // MISS BUFFER PORTS
  wire [            MB_INDEX_W-1:0] alloc_slot;
  wire                              yield_room;
  wire [            MB_INDEX_W-1:0] yield_slot;
  wire                              acq_valid;
  wire [            MB_INDEX_W-1:0] acq_tag;
  wire [            RFA_LINE_W-1:0] acq_line;
  wire                              acq_credit_flag;
  wire                              acq_commit;
  wire                              head_wait;
  wire                              head_beat1;
  wire                              head_park;
  wire                              head_vic_pend;
  wire [             RFA_SET_W-1:0] head_set;
  wire [             RFA_WAY_W-1:0] head_way;
  wire [NUM_SNP_SLOT*SET_WAY_W-1:0] snp_hold_set_way;
  wire [          NUM_SNP_SLOT-1:0] snp_fill_wait;

  // YIELD ACCEPT
  reg                               yield_busy_reg;
  assign co_yld_ready = !yield_busy_reg && yield_room;
  wire                      yield_accept = ca_yld_valid && co_yld_ready;
  wire                      vic_alloc = ca_mb_alloc && ca_vic_valid;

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
      .FLIT_W     (RFA_HGNT_W),
      .CREDITS    (RFA_HGNT_CREDITS),
      .DROP_BAD   (0),
      .DROP_CREDIT(0)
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
  wire [HOME_TYPE_W-1:0] head_type = head_flit[RFA_HGNT_TYPE_LSB+:HOME_TYPE_W];
  wire [RFA_MB_W-1:0] head_tag = head_flit[RFA_HGNT_TAG_LSB+:RFA_MB_W];
  wire [MB_INDEX_W-1:0] head_slot = head_tag[MB_INDEX_W-1:0];
  wire head_tag_known = ({{(32 - RFA_MB_W) {1'b0}}, head_tag} < NUM_MB);
  wire head_beat = head_flit[RFA_HGNT_BEAT_LSB];
  wire [RFA_BEAT_W-1:0] head_data = head_flit[RFA_HGNT_DATA_LSB+:RFA_BEAT_W];
  wire [BEAT_GRAN-1:0] head_poison = head_flit[RFA_HGNT_POISON_LSB+:BEAT_GRAN];
  wire head_hdr_err = head_slice_err[0];
  wire head_data_err = |head_slice_err[RFA_HGNT_PAR_W-1:1];
  wire head_valid = !hgnt_empty;

  wire head_is_grant = (head_type == RFA_HGNT_GRANT);
  wire grant_expected = head_tag_known && (head_beat ? head_beat1 : head_wait);
  wire grant_take = head_valid && !head_hdr_err && head_is_grant && grant_expected;

  // The fill of a way waits until its victim has been read out.
  reg fill_valid_reg;
  wire grant_stall = grant_take && (head_vic_pend || fill_valid_reg);
  wire grant_fill = grant_take && !grant_stall;
  assign hgnt_pop = head_valid && !grant_stall;

  wire retry_take = hgnt_pop && !head_any_err && (head_type == RFA_HGNT_RETRY)
                 && head_tag_known && head_wait;
  wire credit_take = hgnt_pop && !head_any_err && (head_type == RFA_HGNT_CREDIT)
                  && head_tag_known && head_park;
  wire wb_ack_take = hgnt_pop && !head_any_err && (head_type == RFA_HGNT_WB_ACK)
                  && head_tag_known && wb_sent[head_slot];

  // A GRANT beat with bad data slices is still used, with every granule poisoned. Every
  // other parity error drops the flit.
  wire head_par_err = hgnt_pop && head_any_err;
  wire head_unexpected = hgnt_pop && !head_any_err && !grant_fill && !retry_take
                      && !credit_take && !wb_ack_take;

  // FILLS
  reg [RFA_SET_W-1:0] fill_set_reg;
  reg [RFA_WAY_W-1:0] fill_way_reg;
  reg fill_beat_reg;
  reg [RFA_BEAT_W-1:0] fill_data_reg;
  reg [BEAT_GRAN-1:0] fill_poison_reg;
  reg [MB_INDEX_W-1:0] fill_mb_reg;
  wire fill_done = fill_valid_reg && ca_fill_ready;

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

  // READ-OUT RETURN TO WRITEBACK SLOTS
  wire rdo_wb_return = ca_rdo_data_valid && !ca_rdo_dest[RDO_SNOOP_BIT];
  wire [MB_INDEX_W-1:0] rdo_wb_return_slot = ca_rdo_dest[MB_INDEX_W-1:0];

  // MISS BUFFERS
  rfa_coh_mb #(
      .NUM_MB      (NUM_MB),
      .NUM_SNP_SLOT(NUM_SNP_SLOT),
      .TIMEOUT_W   (TIMEOUT_W)
  ) u_mb (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_miss_timeout  (cfg_miss_timeout),
      .tr_miss_line      (tr_miss_line),
      .co_mb_ok          (co_mb_ok),
      .ca_mb_alloc       (ca_mb_alloc),
      .ca_mb_set         (ca_mb_set),
      .ca_mb_way         (ca_mb_way),
      .ca_mb_line        (ca_mb_line),
      .ca_vic_valid      (ca_vic_valid),
      .ca_vic_line       (ca_vic_line),
      .wb_free           (wb_free),
      .miss_line_busy    (miss_line_busy),
      .alloc_slot        (alloc_slot),
      .yield_room        (yield_room),
      .yield_slot        (yield_slot),
      .yield_accept      (yield_accept),
      .ca_yld_line       (ca_yld_line),
      .acq_valid         (acq_valid),
      .acq_tag           (acq_tag),
      .acq_line          (acq_line),
      .acq_credit_flag   (acq_credit_flag),
      .acq_commit        (acq_commit),
      .head_slot         (head_slot),
      .head_beat         (head_beat),
      .head_wait         (head_wait),
      .head_beat1        (head_beat1),
      .head_park         (head_park),
      .head_vic_pend     (head_vic_pend),
      .head_set          (head_set),
      .head_way          (head_way),
      .grant_fill        (grant_fill),
      .retry_take        (retry_take),
      .credit_take       (credit_take),
      .fill_done         (fill_done),
      .fill_beat         (fill_beat_reg),
      .fill_slot         (fill_mb_reg),
      .rdo_wb_return     (rdo_wb_return),
      .rdo_wb_return_slot(rdo_wb_return_slot),
      .snp_hold_set_way  (snp_hold_set_way),
      .snp_fill_wait     (snp_fill_wait),
      .co_tmo_valid      (co_tmo_valid),
      .co_tmo_set        (co_tmo_set),
      .co_tmo_way        (co_tmo_way)
  );

  assign co_tmo = co_tmo_valid;

  // YIELD
  reg yield_hold_pend_reg;
  reg yield_hold_sent_reg;
  reg [RFA_SET_W-1:0] yield_set_reg;
  reg [RFA_WAY_W-1:0] yield_way_reg;
  reg [MB_INDEX_W-1:0] yield_wb_reg;
  wire yield_hold_ack;
  wire yield_done = yield_busy_reg && yield_hold_sent_reg && tr_hold_done_valid && (tr_hold_done_set == yield_set_reg)
               && (tr_hold_done_way == yield_way_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      yield_busy_reg      <= 1'b0;
      yield_hold_pend_reg <= 1'b0;
      yield_hold_sent_reg <= 1'b0;
    end else if (yield_accept) begin
      yield_busy_reg      <= 1'b1;
      yield_hold_pend_reg <= 1'b1;
      yield_hold_sent_reg <= 1'b0;
    end else begin
      if (yield_done) begin
        yield_busy_reg <= 1'b0;
      end
      if (yield_hold_ack) begin
        yield_hold_pend_reg <= 1'b0;
        yield_hold_sent_reg <= 1'b1;
      end else if (yield_done) begin
        yield_hold_sent_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (yield_accept) begin
      yield_set_reg <= ca_yld_set;
      yield_way_reg <= ca_yld_way;
      yield_wb_reg  <= yield_slot;
    end
  end

  // SNOOP SLOTS
  wire lk_wb_vic = vic_alloc && (ca_vic_line == co_snp_line);
  wire lk_wb_yield = yield_accept && (ca_yld_line == co_snp_line);
  wire lk_wb_hit = snp_wb_hit || lk_wb_vic || lk_wb_yield;
  wire [            MB_INDEX_W-1:0] lk_wb_slot = snp_wb_hit ? snp_wb_slot : (lk_wb_vic ? alloc_slot : yield_slot);

  wire snp_rd_req;
  wire [MB_INDEX_W-1:0] snp_rd_wb;
  wire [SNP_SLOT_W-1:0] snp_rd_slot;
  wire snp_rd_grant;
  wire dec_snp_valid;
  wire [SNP_SLOT_W-1:0] dec_snp_slot;
  wire dec_beat;
  wire [RFA_BEAT_W-1:0] dec_data;
  wire [BEAT_GRAN-1:0] dec_poison;
  wire [NUM_SNP_SLOT-1:0] snp_hold_req;
  wire [NUM_SNP_SLOT-1:0] snp_hold_ack;
  wire [NUM_SNP_SLOT-1:0] snp_rdo_req;
  wire [NUM_SNP_SLOT-1:0] snp_rdo_ack;
  wire snp_par_err;
  wire [HOME_TYPE_W-1:0] snp_err_type;
  wire [RFA_SNP_ID_W-1:0] snp_err_id;

  rfa_coh_snp #(
      .SNPRSP_CREDITS(SNPRSP_CREDITS),
      .NUM_MB        (NUM_MB),
      .NUM_SLOT      (NUM_SNP_SLOT),
      .SNOOP_KIND_W  (SNOOP_KIND_W),
      .HOME_TYPE_W   (HOME_TYPE_W)
  ) u_snp (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_snp_valid       (s_snp_valid),
      .s_snp_flit        (s_snp_flit),
      .s_snp_par         (s_snp_par),
      .s_snp_credit      (s_snp_credit),
      .m_snprsp_valid    (m_snprsp_valid),
      .m_snprsp_flit     (m_snprsp_flit),
      .m_snprsp_par      (m_snprsp_par),
      .m_snprsp_credit   (m_snprsp_credit),
      .co_snp_valid      (co_snp_valid),
      .co_snp_line       (co_snp_line),
      .ca_snp_kind       (ca_snp_kind),
      .ca_snp_set        (ca_snp_set),
      .ca_snp_way        (ca_snp_way),
      .lk_wb_hit         (lk_wb_hit),
      .lk_wb_slot        (lk_wb_slot),
      .wb_free           (wb_free),
      .wb_filled         (wb_filled),
      .wb_dirty          (wb_dirty),
      .snp_rd_req        (snp_rd_req),
      .snp_rd_wb         (snp_rd_wb),
      .snp_rd_slot       (snp_rd_slot),
      .snp_rd_grant      (snp_rd_grant),
      .dec_snp_valid     (dec_snp_valid),
      .dec_snp_slot      (dec_snp_slot),
      .dec_beat          (dec_beat),
      .dec_data          (dec_data),
      .dec_poison        (dec_poison),
      .snp_hold_req      (snp_hold_req),
      .snp_hold_set_way  (snp_hold_set_way),
      .snp_hold_ack      (snp_hold_ack),
      .tr_hold_done_valid(tr_hold_done_valid),
      .tr_hold_done_set  (tr_hold_done_set),
      .tr_hold_done_way  (tr_hold_done_way),
      .snp_rdo_req       (snp_rdo_req),
      .snp_rdo_ack       (snp_rdo_ack),
      .snp_fill_wait     (snp_fill_wait),
      .ca_rdo_data_valid (ca_rdo_data_valid),
      .ca_rdo_dest       (ca_rdo_dest),
      .ca_rdo_data       (ca_rdo_data),
      .ca_rdo_poison     (ca_rdo_poison),
      .ca_rdo_dirty      (ca_rdo_dirty),
      .snp_par_err       (snp_par_err),
      .snp_err_type      (snp_err_type),
      .snp_err_id        (snp_err_id)
  );

  // HOLD REQUESTS
  // One hold per cycle goes to the tracker, the yield ahead of snoops. The slot's {set, way}
  // is taken through its one-hot acknowledge.
  reg hold_valid_reg;
  reg [RFA_SET_W-1:0] hold_set_reg;
  reg [RFA_WAY_W-1:0] hold_way_reg;
  wire hold_snp_any = |snp_hold_req;
  wire [SNP_SLOT_W-1:0] hold_snp_slot = lowest_snp(snp_hold_req);
  wire [NUM_SNP_SLOT-1:0] hold_snp_pick = hold_snp_any ? (SNP_ONE << hold_snp_slot) : {NUM_SNP_SLOT{1'b0}};
  reg [SET_WAY_W-1:0] hold_snp_set_way;

  assign yield_hold_ack = yield_hold_pend_reg;
  assign snp_hold_ack   = yield_hold_pend_reg ? {NUM_SNP_SLOT{1'b0}} : hold_snp_pick;

  always @(*) begin : p_hold_select
    integer s;
    hold_snp_set_way = {SET_WAY_W{1'b0}};
    for (s = 0; s < NUM_SNP_SLOT; s = s + 1) begin
      hold_snp_set_way = hold_snp_set_way
                       | (snp_hold_set_way[SET_WAY_W*s+:SET_WAY_W] & {SET_WAY_W{hold_snp_pick[s]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= yield_hold_pend_reg || hold_snp_any;
    end
  end

  always @(posedge clk) begin
    if (yield_hold_pend_reg) begin
      hold_set_reg <= yield_set_reg;
      hold_way_reg <= yield_way_reg;
    end else begin
      hold_set_reg <= hold_snp_set_way[RFA_WAY_W+:RFA_SET_W];
      hold_way_reg <= hold_snp_set_way[RFA_WAY_W-1:0];
    end
  end

  assign co_hold_valid = hold_valid_reg;
  assign co_hold_set   = hold_set_reg;
  assign co_hold_way   = hold_way_reg;

  // READ-OUT REQUESTS
  // Snoop read-outs go first, round-robin among the slots, so a stream of snoops through
  // one slot cannot starve the read-out of another. A new request is loaded only into an
  // empty register.
  wire [NUM_MB-1:0] wb_rdo_req;
  wire [NUM_MB*SET_WAY_W-1:0] wb_rdo_set_way;
  wire [NUM_MB-1:0] wb_rdo_lose;
  wire wb_rdo_room;

  reg rdo_valid_reg;
  reg [RFA_SET_W-1:0] rdo_set_reg;
  reg [RFA_WAY_W-1:0] rdo_way_reg;
  reg [RDO_DEST_W-1:0] rdo_dest_reg;
  reg rdo_lose_reg;

  reg [SNP_SLOT_W-1:0] rdo_snp_last_reg;
  wire rdo_snp_any = |snp_rdo_req;
  wire [SNP_SLOT_W-1:0] rdo_snp_slot = next_snp(snp_rdo_req, rdo_snp_last_reg);
  wire [    NUM_SNP_SLOT-1:0] rdo_snp_pick = rdo_snp_any ? (SNP_ONE << rdo_snp_slot) : {NUM_SNP_SLOT{1'b0}};
  wire rdo_wb_any = (|wb_rdo_req) && wb_rdo_room;
  wire [MB_INDEX_W-1:0] rdo_wb_slot = lowest_mb(wb_rdo_req);
  wire [NUM_MB-1:0] rdo_wb_pick = (|wb_rdo_req) ? (MB_ONE << rdo_wb_slot) : {NUM_MB{1'b0}};
  wire rdo_load_snp = !rdo_valid_reg && rdo_snp_any;
  wire rdo_load_wb = !rdo_valid_reg && !rdo_snp_any && rdo_wb_any;
  wire rdo_load_alloc = !rdo_valid_reg && !rdo_snp_any && !(|wb_rdo_req) && vic_alloc
                     && wb_rdo_room;
  wire rdo_issued = rdo_valid_reg && ca_rdo_ready;
  wire wb_rdo_issued = rdo_issued && !rdo_dest_reg[RDO_SNOOP_BIT];
  reg [SET_WAY_W-1:0] rdo_snp_set_way;
  reg [SET_WAY_W-1:0] rdo_wb_set_way;
  reg rdo_wb_lose;

  always @(*) begin : p_rdo_select
    integer s;
    integer i;
    rdo_snp_set_way = {SET_WAY_W{1'b0}};
    for (s = 0; s < NUM_SNP_SLOT; s = s + 1) begin
      rdo_snp_set_way = rdo_snp_set_way
                      | (snp_hold_set_way[SET_WAY_W*s+:SET_WAY_W] & {SET_WAY_W{rdo_snp_pick[s]}});
    end
    rdo_wb_set_way = {SET_WAY_W{1'b0}};
    rdo_wb_lose    = 1'b0;
    for (i = 0; i < NUM_MB; i = i + 1) begin
      rdo_wb_set_way = rdo_wb_set_way
                     | (wb_rdo_set_way[SET_WAY_W*i+:SET_WAY_W] & {SET_WAY_W{rdo_wb_pick[i]}});
      rdo_wb_lose = rdo_wb_lose | (wb_rdo_lose[i] & rdo_wb_pick[i]);
    end
  end

  assign snp_rdo_ack = rdo_load_snp ? rdo_snp_pick : {NUM_SNP_SLOT{1'b0}};
  wire [NUM_MB-1:0] wb_rdo_ack = rdo_load_wb ? rdo_wb_pick : {NUM_MB{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      rdo_snp_last_reg <= {SNP_SLOT_W{1'b0}};
    end else if (rdo_load_snp) begin
      rdo_snp_last_reg <= rdo_snp_slot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdo_valid_reg <= 1'b0;
    end else if (rdo_load_snp || rdo_load_wb || rdo_load_alloc) begin
      rdo_valid_reg <= 1'b1;
    end else if (rdo_issued) begin
      rdo_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rdo_load_snp) begin
      rdo_set_reg  <= rdo_snp_set_way[RFA_WAY_W+:RFA_SET_W];
      rdo_way_reg  <= rdo_snp_set_way[RFA_WAY_W-1:0];
      rdo_dest_reg <= {1'b1, {(RFA_MB_W - SNP_SLOT_W) {1'b0}}, rdo_snp_slot};
      rdo_lose_reg <= 1'b1;
    end else if (rdo_load_wb) begin
      rdo_set_reg  <= rdo_wb_set_way[RFA_WAY_W+:RFA_SET_W];
      rdo_way_reg  <= rdo_wb_set_way[RFA_WAY_W-1:0];
      rdo_dest_reg <= {1'b0, {(RFA_MB_W - MB_INDEX_W) {1'b0}}, rdo_wb_slot};
      rdo_lose_reg <= rdo_wb_lose;
    end else if (rdo_load_alloc) begin
      rdo_set_reg  <= ca_mb_set;
      rdo_way_reg  <= ca_mb_way;
      rdo_dest_reg <= {1'b0, {(RFA_MB_W - MB_INDEX_W) {1'b0}}, alloc_slot};
      rdo_lose_reg <= 1'b0;
    end
  end

  assign co_rdo_valid = rdo_valid_reg;
  assign co_rdo_set   = rdo_set_reg;
  assign co_rdo_way   = rdo_way_reg;
  assign co_rdo_dest  = rdo_dest_reg;
  assign co_rdo_lose  = rdo_lose_reg;

  // WRITEBACK RAM
  // Row {slot, beat}: one beat, its poison bits and the check bits.
  wire                 wb_ram_wr_en;
  wire [WB_ADDR_W-1:0] wb_ram_wr_addr;
  wire [ WB_ROW_W-1:0] wb_ram_wr_data;
  wire                 wb_ram_rd_en;
  wire [WB_ADDR_W-1:0] wb_ram_rd_addr;
  wire [ WB_ROW_W-1:0] wb_ram_rd_data;

  rfa_ram_1r1w #(
      .DEPTH(2 * NUM_MB),
      .WIDTH(WB_ROW_W)
  ) u_wb_ram (
      .clk    (clk),
      .wr_en  (wb_ram_wr_en),
      .wr_addr(wb_ram_wr_addr),
      .wr_data(wb_ram_wr_data),
      .rd_en  (wb_ram_rd_en),
      .rd_addr(wb_ram_rd_addr),
      .rd_data(wb_ram_rd_data)
  );

  // WRITEBACK SLOTS AND M_HREQ
  rfa_coh_wb #(
      .HREQ_CREDITS(HREQ_CREDITS),
      .NUM_MB      (NUM_MB),
      .SNP_SLOT_W  (SNP_SLOT_W)
  ) u_wb (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_hreq_valid     (m_hreq_valid),
      .m_hreq_flit      (m_hreq_flit),
      .m_hreq_par       (m_hreq_par),
      .m_hreq_credit    (m_hreq_credit),
      .acq_valid        (acq_valid),
      .acq_tag          (acq_tag),
      .acq_line         (acq_line),
      .acq_credit_flag  (acq_credit_flag),
      .acq_commit       (acq_commit),
      .wb_alloc         (vic_alloc),
      .wb_alloc_rdo_now (rdo_load_alloc),
      .wb_alloc_slot    (alloc_slot),
      .wb_alloc_line    (ca_vic_line),
      .wb_alloc_set     (ca_mb_set),
      .wb_alloc_way     (ca_mb_way),
      .wb_yield_alloc   (yield_accept),
      .wb_yield_slot    (yield_slot),
      .wb_yield_line    (ca_yld_line),
      .wb_yield_set     (ca_yld_set),
      .wb_yield_way     (ca_yld_way),
      .wb_rdo_start     (yield_done),
      .wb_rdo_start_slot(yield_wb_reg),
      .wb_rdo_req       (wb_rdo_req),
      .wb_rdo_set_way   (wb_rdo_set_way),
      .wb_rdo_lose      (wb_rdo_lose),
      .wb_rdo_room      (wb_rdo_room),
      .wb_rdo_ack       (wb_rdo_ack),
      .wb_rdo_issued    (wb_rdo_issued),
      .ca_rdo_data_valid(ca_rdo_data_valid),
      .ca_rdo_dest      (ca_rdo_dest),
      .ca_rdo_data      (ca_rdo_data),
      .ca_rdo_poison    (ca_rdo_poison),
      .ca_rdo_dirty     (ca_rdo_dirty),
      .wb_ack           (wb_ack_take),
      .wb_ack_slot      (head_slot),
      .wb_free          (wb_free),
      .wb_sent          (wb_sent),
      .wb_filled        (wb_filled),
      .wb_dirty         (wb_dirty),
      .miss_line        (tr_miss_line),
      .miss_line_busy   (miss_line_busy),
      .snp_line         (co_snp_line),
      .snp_wb_hit       (snp_wb_hit),
      .snp_wb_slot      (snp_wb_slot),
      .snp_rd_req       (snp_rd_req),
      .snp_rd_wb        (snp_rd_wb),
      .snp_rd_slot      (snp_rd_slot),
      .snp_rd_grant     (snp_rd_grant),
      .dec_snp_valid    (dec_snp_valid),
      .dec_snp_slot     (dec_snp_slot),
      .dec_beat         (dec_beat),
      .dec_data         (dec_data),
      .dec_poison       (dec_poison),
      .ram_wr_en        (wb_ram_wr_en),
      .ram_wr_addr      (wb_ram_wr_addr),
      .ram_wr_data      (wb_ram_wr_data),
      .ram_rd_en        (wb_ram_rd_en),
      .ram_rd_addr      (wb_ram_rd_addr),
      .ram_rd_data      (wb_ram_rd_data),
      .co_ce            (co_ce),
      .co_ue            (co_ue),
      .co_err_syndrome  (co_err_syndrome),
      .co_err_row       (co_err_row)
  );

  // HOME-CHANNEL ERRORS
  // A grant-channel error and a snoop parity error in one cycle both raise the cause, and
  // the grant channel's is the one logged.
  reg                     home_err_reg;
  reg                     home_err_chan_reg;
  reg                     home_err_kind_reg;
  reg  [ HOME_TYPE_W-1:0] home_err_type_reg;
  reg                     home_err_beat_reg;
  reg  [RFA_SNP_ID_W-1:0] home_err_id_reg;
  wire                    hgnt_err = head_par_err || head_unexpected;

  always @(posedge clk) begin
    if (!rst_n) begin
      home_err_reg <= 1'b0;
    end else begin
      home_err_reg <= hgnt_err || snp_par_err;
    end
  end

  always @(posedge clk) begin
    if (hgnt_err) begin
      home_err_chan_reg <= 1'b0;
      home_err_kind_reg <= head_par_err ? KIND_PARITY : KIND_UNEXPECTED;
      home_err_type_reg <= head_type;
      home_err_beat_reg <= head_beat;
      home_err_id_reg   <= {{(RFA_SNP_ID_W - RFA_MB_W) {1'b0}}, head_tag};
    end else begin
      home_err_chan_reg <= 1'b1;
      home_err_kind_reg <= KIND_PARITY;
      home_err_type_reg <= snp_err_type;
      home_err_beat_reg <= 1'b0;
      home_err_id_reg   <= snp_err_id;
    end
  end

  assign co_home_err      = home_err_reg;
  assign co_home_err_chan = home_err_chan_reg;
  assign co_home_err_kind = home_err_kind_reg;
  assign co_home_err_type = home_err_type_reg;
  assign co_home_err_beat = home_err_beat_reg;
  assign co_home_err_id   = home_err_id_reg;

endmodule
