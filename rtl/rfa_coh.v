// Coherence agent: miss buffers, writebacks, grants, snoops, holds and timeouts.
`include "rfa_widths.vh"
module rfa_coh #(
    parameter integer HREQ_CREDITS   = `RFA_HREQ_CREDITS,
    parameter integer SNPRSP_CREDITS = `RFA_SNPRSP_CREDITS,
    parameter integer NUM_MB         = `RFA_NUM_MB,
    parameter integer NUM_SNP_SLOT   = `RFA_NUM_SNP_SLOT,
    parameter integer TIMEOUT_W      = `RFA_MISS_TIMEOUT_W,
    parameter integer SNOOP_KIND_W   = `RFA_SNOOP_KIND_W,
    parameter integer HOME_TYPE_W    = `RFA_HOME_TYPE_W,
    parameter integer WB_WAIT_LIMIT  = 64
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
  localparam integer BEAT_GRAN = RFA_BEAT_W / RFA_GRAN_W;
  localparam integer SET_WAY_W = RFA_SET_W + RFA_WAY_W;
  localparam integer SNP_SLOT_W = $clog2(NUM_SNP_SLOT);
  localparam integer RDO_SNOOP_BIT = RFA_MB_W;
  localparam integer WB_ROW_W = RFA_WB_DATA_W + RFA_WB_CHECK_W;
  localparam integer WB_ADDR_W = MB_INDEX_W + 1;

  // HOME ERROR LOG FIELDS
  localparam KIND_PARITY = 1'b0;
  localparam KIND_UNEXPECTED = 1'b1;

  // WRITEBACK SLOT STATUS
  wire [                NUM_MB-1:0] wb_free;
  wire [                NUM_MB-1:0] wb_free_next;
  wire [                NUM_MB-1:0] wb_sent;
  wire [                NUM_MB-1:0] wb_filled;
  wire [                NUM_MB-1:0] wb_dirty;
  wire                              miss_line_busy;
  wire                              wb_backlog;
  wire                              snp_wb_hit;
  wire [            MB_INDEX_W-1:0] snp_wb_slot;

  // MISS BUFFER PORTS
  wire [            MB_INDEX_W-1:0] alloc_slot;
  wire [            MB_INDEX_W-1:0] yield_slot;
  wire                              acq_valid;
  wire [            MB_INDEX_W-1:0] acq_tag;
  wire [            RFA_LINE_W-1:0] acq_line;
  wire                              acq_credit_flag;
  wire                              acq_commit;
  wire                              beat_wait;
  wire                              beat_second;
  wire                              beat_vic_pend;
  wire [             RFA_SET_W-1:0] beat_set;
  wire [             RFA_WAY_W-1:0] beat_way;
  wire                              msg_wait;
  wire                              msg_park;
  wire [NUM_SNP_SLOT*SET_WAY_W-1:0] snp_hold_set_way;
  wire [          NUM_SNP_SLOT-1:0] snp_fill_wait;
  wire [          NUM_SNP_SLOT-1:0] snp_look;

  // YIELD ACCEPT
  reg                               yield_busy_reg;
  wire                              yield_accept = ca_yld_valid && co_yld_ready;
  wire                              yield_idle_next;
  wire                              vic_alloc = ca_mb_alloc && ca_vic_valid;

  // GRANT CHANNEL
  wire [            MB_INDEX_W-1:0] beat_slot;
  wire                              beat_number;
  wire [            MB_INDEX_W-1:0] msg_slot;
  wire                              grant_fill;
  wire                              retry_take;
  wire                              credit_take;
  wire                              wb_ack_take;
  wire                              fill_done;
  wire [            MB_INDEX_W-1:0] fill_slot;
  wire                              head_par_err;
  wire                              head_unexpected;
  wire [           HOME_TYPE_W-1:0] head_type;
  wire                              head_beat;
  wire [              RFA_MB_W-1:0] head_tag;

  rfa_coh_grant #(
      .NUM_MB     (NUM_MB),
      .HOME_TYPE_W(HOME_TYPE_W)
  ) u_grant (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_hgnt_valid   (s_hgnt_valid),
      .s_hgnt_flit    (s_hgnt_flit),
      .s_hgnt_par     (s_hgnt_par),
      .s_hgnt_credit  (s_hgnt_credit),
      .beat_slot      (beat_slot),
      .beat_number    (beat_number),
      .beat_wait      (beat_wait),
      .beat_second    (beat_second),
      .beat_vic_pend  (beat_vic_pend),
      .beat_set       (beat_set),
      .beat_way       (beat_way),
      .grant_fill     (grant_fill),
      .msg_slot       (msg_slot),
      .msg_wait       (msg_wait),
      .msg_park       (msg_park),
      .wb_sent        (wb_sent),
      .retry_take     (retry_take),
      .credit_take    (credit_take),
      .wb_ack_take    (wb_ack_take),
      .co_fill_valid  (co_fill_valid),
      .co_fill_set    (co_fill_set),
      .co_fill_way    (co_fill_way),
      .co_fill_beat   (co_fill_beat),
      .co_fill_data   (co_fill_data),
      .co_fill_poison (co_fill_poison),
      .ca_fill_ready  (ca_fill_ready),
      .fill_done      (fill_done),
      .fill_slot      (fill_slot),
      .head_par_err   (head_par_err),
      .head_unexpected(head_unexpected),
      .head_type      (head_type),
      .head_beat      (head_beat),
      .head_tag       (head_tag)
  );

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
      .wb_free_next      (wb_free_next),
      .miss_line_busy    (miss_line_busy),
      .wb_backlog        (wb_backlog),
      .alloc_slot        (alloc_slot),
      .ca_yld_valid      (ca_yld_valid),
      .ca_yld_line       (ca_yld_line),
      .yield_idle_next   (yield_idle_next),
      .co_yld_ready      (co_yld_ready),
      .yield_slot        (yield_slot),
      .yield_accept      (yield_accept),
      .acq_valid         (acq_valid),
      .acq_tag           (acq_tag),
      .acq_line          (acq_line),
      .acq_credit_flag   (acq_credit_flag),
      .acq_commit        (acq_commit),
      .beat_slot         (beat_slot),
      .beat_number       (beat_number),
      .beat_wait         (beat_wait),
      .beat_second       (beat_second),
      .beat_vic_pend     (beat_vic_pend),
      .beat_set          (beat_set),
      .beat_way          (beat_way),
      .grant_fill        (grant_fill),
      .msg_slot          (msg_slot),
      .msg_wait          (msg_wait),
      .msg_park          (msg_park),
      .retry_take        (retry_take),
      .credit_take       (credit_take),
      .fill_done         (fill_done),
      .fill_beat         (co_fill_beat),
      .fill_slot         (fill_slot),
      .rdo_wb_return     (rdo_wb_return),
      .rdo_wb_return_slot(rdo_wb_return_slot),
      .snp_look          (snp_look),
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
  assign yield_idle_next = !yield_accept && (!yield_busy_reg || yield_done);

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
  wire [RFA_LINE_W-1:0] match_line;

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
  wire [NUM_SNP_SLOT-1:0] snp_rdo_taken;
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
      .match_line        (match_line),
      .lk_wb_hit         (snp_wb_hit),
      .lk_wb_slot        (snp_wb_slot),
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
      .snp_look          (snp_look),
      .snp_rdo_req       (snp_rdo_req),
      .snp_fill_wait     (snp_fill_wait),
      .snp_rdo_ack       (snp_rdo_ack),
      .snp_rdo_taken     (snp_rdo_taken),
      .ca_rdo_data_valid (ca_rdo_data_valid),
      .ca_rdo_dest       (ca_rdo_dest),
      .ca_rdo_data       (ca_rdo_data),
      .ca_rdo_poison     (ca_rdo_poison),
      .ca_rdo_dirty      (ca_rdo_dirty),
      .snp_par_err       (snp_par_err),
      .snp_err_type      (snp_err_type),
      .snp_err_id        (snp_err_id)
  );

  // HOLD AND READ-OUT REQUESTS
  wire [NUM_MB-1:0] wb_rdo_req;
  wire [NUM_MB*SET_WAY_W-1:0] wb_rdo_set_way;
  wire [NUM_MB-1:0] wb_rdo_lose;
  wire wb_rdo_room;
  wire [NUM_MB-1:0] wb_rdo_ack;
  wire wb_rdo_issued;
  wire rdo_load_alloc;

  rfa_coh_rdo #(
      .NUM_MB       (NUM_MB),
      .NUM_SNP_SLOT (NUM_SNP_SLOT),
      .WB_WAIT_LIMIT(WB_WAIT_LIMIT)
  ) u_rdo (
      .clk              (clk),
      .rst_n            (rst_n),
      .yield_hold_pend  (yield_hold_pend_reg),
      .yield_set        (yield_set_reg),
      .yield_way        (yield_way_reg),
      .yield_hold_ack   (yield_hold_ack),
      .co_hold_valid    (co_hold_valid),
      .co_hold_set      (co_hold_set),
      .co_hold_way      (co_hold_way),
      .snp_hold_req     (snp_hold_req),
      .snp_hold_set_way (snp_hold_set_way),
      .snp_hold_ack     (snp_hold_ack),
      .snp_rdo_req      (snp_rdo_req),
      .snp_rdo_ack      (snp_rdo_ack),
      .snp_rdo_taken    (snp_rdo_taken),
      .wb_rdo_req       (wb_rdo_req),
      .wb_rdo_set_way   (wb_rdo_set_way),
      .wb_rdo_lose      (wb_rdo_lose),
      .wb_rdo_room      (wb_rdo_room),
      .wb_rdo_ack       (wb_rdo_ack),
      .wb_rdo_issued    (wb_rdo_issued),
      .wb_rdo_start     (yield_done),
      .wb_rdo_start_slot(yield_wb_reg),
      .vic_alloc        (vic_alloc),
      .alloc_slot       (alloc_slot),
      .ca_mb_set        (ca_mb_set),
      .ca_mb_way        (ca_mb_way),
      .rdo_load_alloc   (rdo_load_alloc),
      .co_rdo_valid     (co_rdo_valid),
      .co_rdo_set       (co_rdo_set),
      .co_rdo_way       (co_rdo_way),
      .co_rdo_dest      (co_rdo_dest),
      .co_rdo_lose      (co_rdo_lose),
      .ca_rdo_ready     (ca_rdo_ready)
  );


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
      .wb_ack_slot      (msg_slot),
      .wb_backlog       (wb_backlog),
      .wb_free          (wb_free),
      .wb_free_next     (wb_free_next),
      .wb_sent          (wb_sent),
      .wb_filled        (wb_filled),
      .wb_dirty         (wb_dirty),
      .miss_line        (tr_miss_line),
      .miss_line_busy   (miss_line_busy),
      .snp_line         (match_line),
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
