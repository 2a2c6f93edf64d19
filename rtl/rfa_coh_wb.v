// Writeback slots of the coherence agent and the m_hreq sender.
`include "rfa_widths.vh"
module rfa_coh_wb #(
    parameter integer HREQ_CREDITS = `RFA_HREQ_CREDITS,
    parameter integer NUM_MB       = `RFA_NUM_MB,
    parameter integer MB_INDEX_W   = (NUM_MB > 1) ? $clog2(NUM_MB) : 1,
    parameter integer SNP_SLOT_W   = $clog2(`RFA_NUM_SNP_SLOT)
) (
    input wire clk,
    input wire rst_n,

    // REQUESTS TO THE HOME NODE
    output wire                       m_hreq_valid,
    output wire [    `RFA_HREQ_W-1:0] m_hreq_flit,
    output wire [`RFA_HREQ_PAR_W-1:0] m_hreq_par,
    input  wire                       m_hreq_credit,

    // ACQUIRES FROM THE MISS BUFFERS
    input wire acq_valid,
    input wire [MB_INDEX_W-1:0] acq_tag,
    input wire [`RFA_LINE_W-1:0] acq_line,
    input wire acq_credit_flag,  // a resend, which goes before any writeback start
    output wire acq_commit,

    // SLOT ALLOCATION
    input wire                   wb_alloc,
    input wire                   wb_alloc_rdo_now,  // read-out request loaded in this cycle
    input wire [ MB_INDEX_W-1:0] wb_alloc_slot,
    input wire [`RFA_LINE_W-1:0] wb_alloc_line,
    input wire [ `RFA_SET_W-1:0] wb_alloc_set,
    input wire [ `RFA_WAY_W-1:0] wb_alloc_way,
    input wire                   wb_yield_alloc,    // read-out asked later, after the hold
    input wire [ MB_INDEX_W-1:0] wb_yield_slot,
    input wire [`RFA_LINE_W-1:0] wb_yield_line,
    input wire [ `RFA_SET_W-1:0] wb_yield_set,
    input wire [ `RFA_WAY_W-1:0] wb_yield_way,
    input wire                   wb_rdo_start,
    input wire [ MB_INDEX_W-1:0] wb_rdo_start_slot,

    // READ-OUT REQUESTS AND DATA
    output wire [                        NUM_MB-1:0] wb_rdo_req,
    output wire [NUM_MB*(`RFA_SET_W+`RFA_WAY_W)-1:0] wb_rdo_set_way,     // {set, way} per slot
    output wire [                        NUM_MB-1:0] wb_rdo_lose,
    output wire                                      wb_rdo_room,
    input  wire [                        NUM_MB-1:0] wb_rdo_ack,
    input  wire                                      wb_rdo_issued,
    input  wire                                      ca_rdo_data_valid,
    input  wire [                       `RFA_MB_W:0] ca_rdo_dest,
    input  wire [             `RFA_LINE_BYTES*8-1:0] ca_rdo_data,
    input  wire [                 `RFA_NUM_BANK-1:0] ca_rdo_poison,
    input  wire                                      ca_rdo_dirty,

    // WB_ACK
    input wire                  wb_ack,
    input wire [MB_INDEX_W-1:0] wb_ack_slot,

    // SLOT STATUS
    output wire                   wb_backlog,      // enough writebacks wait to start
    output wire [     NUM_MB-1:0] wb_free,
    output reg  [     NUM_MB-1:0] wb_free_next,
    output wire [     NUM_MB-1:0] wb_sent,
    output wire [     NUM_MB-1:0] wb_filled,
    output wire [     NUM_MB-1:0] wb_dirty,
    input  wire [`RFA_LINE_W-1:0] miss_line,
    output wire                   miss_line_busy,
    input  wire [`RFA_LINE_W-1:0] snp_line,
    output wire                   snp_wb_hit,
    output wire [ MB_INDEX_W-1:0] snp_wb_slot,

    // SNOOP READS
    input  wire                               snp_rd_req,
    input  wire [             MB_INDEX_W-1:0] snp_rd_wb,
    input  wire [             SNP_SLOT_W-1:0] snp_rd_slot,
    output wire                               snp_rd_grant,
    output wire                               dec_snp_valid,
    output wire [             SNP_SLOT_W-1:0] dec_snp_slot,
    output wire                               dec_beat,
    output wire [            `RFA_BEAT_W-1:0] dec_data,
    output wire [`RFA_BEAT_W/`RFA_GRAN_W-1:0] dec_poison,

    // WRITEBACK RAM, placed in rfa_coh
    output wire                                      ram_wr_en,
    output wire [                      MB_INDEX_W:0] ram_wr_addr,
    output wire [`RFA_WB_DATA_W+`RFA_WB_CHECK_W-1:0] ram_wr_data,
    output wire                                      ram_rd_en,
    output wire [                      MB_INDEX_W:0] ram_rd_addr,
    input  wire [`RFA_WB_DATA_W+`RFA_WB_CHECK_W-1:0] ram_rd_data,

    // ECC ERRORS
    output wire                       co_ce,
    output wire                       co_ue,
    output wire [`RFA_WB_CHECK_W-1:0] co_err_syndrome,
    output wire [        `RFA_MB_W:0] co_err_row
);

  `include "rfa_defs.vh"

  localparam integer NUM_SLOT = NUM_MB;
  localparam integer WB_ROW_W = RFA_WB_DATA_W + RFA_WB_CHECK_W;
  localparam integer WB_ADDR_W = MB_INDEX_W + 1;
  localparam integer SET_WAY_W = RFA_SET_W + RFA_WAY_W;
  localparam integer LINE_DATA_W = RFA_LINE_BYTES * 8;
  localparam integer BEAT_GRAN = RFA_BEAT_W / RFA_GRAN_W;
  localparam integer RDO_SNOOP_BIT = RFA_MB_W;
  localparam integer RDO_DEPTH = 2;
  localparam integer RDO_COUNT_W = $clog2(RDO_DEPTH + 1);
  localparam integer RDO_W = MB_INDEX_W + LINE_DATA_W + RFA_NUM_BANK + 1;
  localparam integer HREQ_TYPE_W = 2;
  localparam integer HREQ_CNT_W = $clog2(HREQ_CREDITS + 1);
  localparam [HREQ_CNT_W-1:0] TWO_CREDITS = 2;
  localparam [RDO_COUNT_W-1:0] RDO_ROOM = RDO_DEPTH[RDO_COUNT_W-1:0];
  localparam integer WB_STATE_W = 3;
  localparam integer SLOT_COUNT_W = $clog2(NUM_SLOT + 1);
  localparam integer UNSENT_W = (NUM_SLOT > 4) ? SLOT_COUNT_W : 3;
  localparam [UNSENT_W-1:0] BACKLOG_LIMIT = 4;

  // SLOT STATES
  localparam [WB_STATE_W-1:0] WB_FREE = 0;
  localparam [WB_STATE_W-1:0] WB_RDO = 1;  // waiting for the line read-out
  localparam [WB_STATE_W-1:0] WB_READY = 2;  // both beats in the RAM
  localparam [WB_STATE_W-1:0] WB_SEND = 3;  // beat reads started
  localparam [WB_STATE_W-1:0] WB_SENT = 4;  // waiting for WB_ACK

  reg [WB_STATE_W-1:0] state_reg   [0:NUM_SLOT-1];
  reg [RFA_LINE_W-1:0] line_reg    [0:NUM_SLOT-1];
  reg [ RFA_SET_W-1:0] set_reg     [0:NUM_SLOT-1];
  reg [ RFA_WAY_W-1:0] way_reg     [0:NUM_SLOT-1];
  reg                  dirty_reg   [0:NUM_SLOT-1];
  reg                  rdo_pend_reg[0:NUM_SLOT-1];
  reg                  lose_reg    [0:NUM_SLOT-1];

  function [MB_INDEX_W-1:0] lowest_slot;
    input [NUM_SLOT-1:0] vector;
    integer k;
    begin
      lowest_slot = {MB_INDEX_W{1'b0}};
      for (k = NUM_SLOT - 1; k >= 0; k = k - 1) begin
        if (vector[k]) lowest_slot = k[MB_INDEX_W-1:0];
      end
    end
  endfunction

  // STATUS VECTORS AND LINE MATCHES
  reg [NUM_SLOT-1:0] free_vec;
  reg [NUM_SLOT-1:0] sent_vec;
  reg [NUM_SLOT-1:0] filled_vec;
  reg [NUM_SLOT-1:0] dirty_vec;
  reg [NUM_SLOT-1:0] rdo_vec;
  reg [NUM_SLOT-1:0] lose_vec;
  reg [NUM_SLOT-1:0] miss_match;
  reg [NUM_SLOT-1:0] snp_match;

  always @(*) begin : p_slot_vectors
    integer i;
    for (i = 0; i < NUM_SLOT; i = i + 1) begin
      free_vec[i] = (state_reg[i] == WB_FREE);
      sent_vec[i] = (state_reg[i] == WB_SENT);
      filled_vec[i] = (state_reg[i] == WB_READY) || (state_reg[i] == WB_SEND)
                    || (state_reg[i] == WB_SENT);
      dirty_vec[i] = dirty_reg[i];
      rdo_vec[i] = rdo_pend_reg[i];
      lose_vec[i] = lose_reg[i];
      miss_match[i] = (state_reg[i] != WB_FREE) && (line_reg[i] == miss_line);
      snp_match[i] = (state_reg[i] != WB_FREE) && (line_reg[i] == snp_line);
    end
  end

  // A slot taken in this cycle is busy and a slot acknowledged in this cycle free in the next.
  always @(*) begin : p_free_next
    integer i;
    for (i = 0; i < NUM_SLOT; i = i + 1) begin
      wb_free_next[i] = (free_vec[i] && !(wb_alloc && (wb_alloc_slot == i[MB_INDEX_W-1:0]))
                      && !(wb_yield_alloc && (wb_yield_slot == i[MB_INDEX_W-1:0])))
                      || (wb_ack && (wb_ack_slot == i[MB_INDEX_W-1:0]));
    end
  end

  assign wb_free        = free_vec;
  assign wb_sent        = sent_vec;
  assign wb_filled      = filled_vec;
  assign wb_dirty       = dirty_vec;
  assign wb_rdo_req     = rdo_vec;
  assign wb_rdo_lose    = lose_vec;
  assign miss_line_busy = |miss_match;
  assign snp_wb_hit     = |snp_match;
  assign snp_wb_slot    = lowest_slot(snp_match);

  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_SLOT*RFA_LINE_W-1:0] line_flat;  // read by the checker only
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;
  generate
    for (g = 0; g < NUM_SLOT; g = g + 1) begin : g_set_way
      assign wb_rdo_set_way[SET_WAY_W*g+:SET_WAY_W] = {set_reg[g], way_reg[g]};
      assign line_flat[RFA_LINE_W*g+:RFA_LINE_W]    = line_reg[g];
    end
  endgenerate

  // READ-OUT DATA QUEUE
  // Each read-out brings a whole line but the RAM takes one beat per cycle, so lines wait
  // here. Read-outs into writeback slots are issued only while this queue has room for
  // every one in flight.
  wire                   rdo_push = ca_rdo_data_valid && !ca_rdo_dest[RDO_SNOOP_BIT];
  wire [      RDO_W-1:0] rdo_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   rdo_full;  // read by the checker only, issue is limited by wb_rdo_room
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   rdo_empty;
  wire [RDO_COUNT_W-1:0] rdo_count;
  reg                    rdo_beat_reg;
  wire                   rdo_pop = !rdo_empty && rdo_beat_reg;

  rfa_fifo #(
      .DEPTH(RDO_DEPTH),
      .WIDTH(RDO_W)
  ) u_rdo_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rdo_push),
      .push_data({ca_rdo_dirty, ca_rdo_poison, ca_rdo_data, ca_rdo_dest[MB_INDEX_W-1:0]}),
      .pop      (rdo_pop),
      .head     (rdo_head),
      .full     (rdo_full),
      .empty    (rdo_empty),
      .count    (rdo_count)
  );

  reg [RDO_COUNT_W-1:0] rdo_inflight_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdo_inflight_reg <= {RDO_COUNT_W{1'b0}};
      rdo_beat_reg     <= 1'b0;
    end else begin
      rdo_inflight_reg <= rdo_inflight_reg + {{(RDO_COUNT_W - 1) {1'b0}}, wb_rdo_issued}
                        - {{(RDO_COUNT_W - 1) {1'b0}}, rdo_push};
      if (!rdo_empty) begin
        rdo_beat_reg <= !rdo_beat_reg;
      end
    end
  end

  assign wb_rdo_room = ({1'b0, rdo_inflight_reg} + {1'b0, rdo_count}) < {1'b0, RDO_ROOM};

  wire [MB_INDEX_W-1:0] rdo_head_slot = rdo_head[MB_INDEX_W-1:0];
  wire [LINE_DATA_W-1:0] rdo_head_data = rdo_head[MB_INDEX_W+:LINE_DATA_W];
  wire [RFA_NUM_BANK-1:0] rdo_head_poison = rdo_head[MB_INDEX_W+LINE_DATA_W+:RFA_NUM_BANK];
  wire rdo_head_dirty = rdo_head[RDO_W-1];

  // RAM WRITE
  wire [RFA_WB_DATA_W-1:0] wr_word = rdo_beat_reg ? {rdo_head_poison[BEAT_GRAN+:BEAT_GRAN], rdo_head_data[RFA_BEAT_W+:RFA_BEAT_W]}
                                                  : {rdo_head_poison[0+:BEAT_GRAN], rdo_head_data[0+:RFA_BEAT_W]};
  wire [RFA_WB_CHECK_W-1:0] wr_check;

  rfa_secded_enc #(
      .DATA_W (RFA_WB_DATA_W),
      .CHECK_W(RFA_WB_CHECK_W)
  ) u_wb_enc (
      .data (wr_word),
      .check(wr_check)
  );

  // RAM READ ARBITRATION
  // A writeback start takes two read cycles and two credits in a row, so it needs two
  // credits up front and the acquire path stays off the counter in its second cycle.
  reg wb_beat1_reg;
  reg [MB_INDEX_W-1:0] wb_send_slot_reg;
  reg snp_beat1_reg;
  reg [MB_INDEX_W-1:0] snp_rd_wb_reg;
  reg [SNP_SLOT_W-1:0] snp_rd_slot_reg;
  reg p3_valid_reg;
  reg p3_snoop_reg;
  wire credit_ok;
  wire [HREQ_CNT_W-1:0] credit_count;

  reg p1_valid_reg;
  reg p1_snoop_reg;
  reg p2_valid_reg;
  reg p2_snoop_reg;
  reg direct_beat1_reg;

  // M_HREQ ARBITRATION
  // Beats already started go first, then a waiting resend, then first acquires and
  // writeback starts in turn. No writeback starts while a resend waits, so a resend waits
  // for at most the beats of one writeback. A first acquire that leaves while a writeback
  // waits gives the next turn to writebacks, and any writeback start, direct or from the
  // RAM, taken while a first acquire waits gives it to that acquire. The acquire keeps its
  // turn while beats or credits hold it off, so at most one start passes it.
  wire ram_beats_due = wb_beat1_reg || (p1_valid_reg && !p1_snoop_reg)
                    || (p2_valid_reg && !p2_snoop_reg) || (p3_valid_reg && !p3_snoop_reg);
  wire out_busy = (p3_valid_reg && !p3_snoop_reg) || wb_beat1_reg || direct_beat1_reg;
  wire port_free = !wb_beat1_reg && !snp_beat1_reg;
  wire resend_wait = acq_valid && acq_credit_flag;

  // Writebacks start in the order their lines were read out. The lines in the RAM are older
  // than the one at the head of the read-out queue, so a direct writeback goes only when
  // none waits in the RAM.
  wire ready_empty;
  wire [MB_INDEX_W-1:0] ready_head;
  reg head_sent_reg;  // the line at the read-out queue head has gone out direct
  wire ready_push = rdo_pop && !head_sent_reg;
  wire wb_any_ready = !ready_empty;
  wire [MB_INDEX_W-1:0] wb_start_slot = ready_head;
  wire [MB_INDEX_W-1:0] arrive_slot = ca_rdo_dest[MB_INDEX_W-1:0];
  wire direct_ready = !rdo_empty && (state_reg[rdo_head_slot] == WB_RDO) && !head_sent_reg;
  wire arrive_ready = rdo_push && rdo_empty && (state_reg[arrive_slot] == WB_RDO);
  wire wb_waiting = wb_any_ready || direct_ready || arrive_ready;
  wire first_wait = acq_valid && !acq_credit_flag;
  reg wb_owed_reg;
  reg acq_owed_reg;  // a first acquire waits and has the next turn
  wire direct_want;

  assign acq_commit = acq_valid && credit_ok && !out_busy && !direct_want
                   && (acq_credit_flag || !(wb_owed_reg && wb_waiting));

  // DIRECT WRITEBACK
  // A victim line is sent straight from the cache's read-out data when the read-out queue
  // is empty, or else from the queue head, while it is written into the RAM, when the
  // channel is quiet and two credits are there. This keeps the writeback slot, and with it
  // the miss buffer of the same index, free for reuse about six cycles earlier. Otherwise
  // the beats are read back from the RAM later. A direct start goes ahead of a first
  // acquire unless one is owed, because the slot turn limits the rate of distinct misses.
  assign direct_want = (arrive_ready || (direct_ready && !rdo_beat_reg)) && !ram_beats_due
                    && !direct_beat1_reg && ready_empty && !resend_wait && !acq_owed_reg
                    && (credit_count >= TWO_CREDITS);
  wire direct_start = direct_want && !acq_commit;

  wire wb_start = wb_any_ready && port_free && !resend_wait && !acq_owed_reg && !acq_commit
                && !direct_start && !direct_beat1_reg && (credit_count >= TWO_CREDITS);
  assign snp_rd_grant = snp_rd_req && port_free && !wb_start;

  /* verilator lint_off UNUSEDSIGNAL */
  wire ready_full;  // read by the checker only, a slot is queued once
  wire [SLOT_COUNT_W-1:0] ready_count;  // read by the checker only
  /* verilator lint_on UNUSEDSIGNAL */

  rfa_fifo #(
      .DEPTH(NUM_SLOT),
      .WIDTH(MB_INDEX_W)
  ) u_ready_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ready_push),
      .push_data(rdo_head_slot),
      .pop      (wb_start),
      .head     (ready_head),
      .full     (ready_full),
      .empty    (ready_empty),
      .count    (ready_count)
  );

  // WRITEBACK BACKLOG
  // Counts the writebacks taken and not yet started. Miss buffers are not taken while four
  // or more wait, so that a writeback never waits behind more than a few others.
  reg [UNSENT_W-1:0] unsent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      unsent_reg <= {UNSENT_W{1'b0}};
    end else begin
      unsent_reg <= unsent_reg + {{(UNSENT_W - 1) {1'b0}}, wb_alloc}
                  + {{(UNSENT_W - 1) {1'b0}}, wb_yield_alloc}
                  - {{(UNSENT_W - 1) {1'b0}}, wb_start || direct_start};
    end
  end

  assign wb_backlog = (unsent_reg >= BACKLOG_LIMIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      acq_owed_reg <= 1'b0;
    end else if (acq_commit && !acq_credit_flag) begin
      acq_owed_reg <= 1'b0;
    end else if ((wb_start || direct_start) && first_wait) begin
      acq_owed_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_owed_reg <= 1'b0;
    end else if (wb_start || direct_start) begin
      wb_owed_reg <= 1'b0;
    end else if (acq_commit && !acq_credit_flag && wb_waiting) begin
      wb_owed_reg <= 1'b1;
    end
  end

  wire credit_send = acq_commit || wb_start || wb_beat1_reg || direct_start || direct_beat1_reg;

  rfa_credit_cnt #(
      .INIT(HREQ_CREDITS),
      .MAX (HREQ_CREDITS)
  ) u_hreq_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .credit    (m_hreq_credit),
      .send      (credit_send),
      .has_credit(credit_ok),
      .count     (credit_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_beat1_reg     <= 1'b0;
      snp_beat1_reg    <= 1'b0;
      direct_beat1_reg <= 1'b0;
      head_sent_reg    <= 1'b0;
    end else begin
      if (rdo_pop) begin
        head_sent_reg <= 1'b0;
      end else if (direct_start) begin
        head_sent_reg <= 1'b1;
      end
      wb_beat1_reg     <= wb_start;
      snp_beat1_reg    <= snp_rd_grant;
      direct_beat1_reg <= direct_start;
    end
  end

  always @(posedge clk) begin
    if (wb_start) begin
      wb_send_slot_reg <= wb_start_slot;
    end
    if (snp_rd_grant) begin
      snp_rd_wb_reg   <= snp_rd_wb;
      snp_rd_slot_reg <= snp_rd_slot;
    end
  end

  reg                  rd_en;
  reg [ WB_ADDR_W-1:0] rd_addr;
  reg                  p0_snoop;
  reg [MB_INDEX_W-1:0] p0_wb;
  reg                  p0_beat;

  always @(*) begin
    rd_en    = 1'b0;
    rd_addr  = {WB_ADDR_W{1'b0}};
    p0_snoop = 1'b0;
    p0_wb    = {MB_INDEX_W{1'b0}};
    p0_beat  = 1'b0;
    if (wb_start) begin
      rd_en   = 1'b1;
      p0_wb   = wb_start_slot;
      p0_beat = 1'b0;
    end else if (wb_beat1_reg) begin
      rd_en   = 1'b1;
      p0_wb   = wb_send_slot_reg;
      p0_beat = 1'b1;
    end else if (snp_rd_grant) begin
      rd_en    = 1'b1;
      p0_snoop = 1'b1;
      p0_wb    = snp_rd_wb;
      p0_beat  = 1'b0;
    end else if (snp_beat1_reg) begin
      rd_en    = 1'b1;
      p0_snoop = 1'b1;
      p0_wb    = snp_rd_wb_reg;
      p0_beat  = 1'b1;
    end
    rd_addr = {p0_wb, p0_beat};
  end

  wire [SNP_SLOT_W-1:0] p0_slot = snp_rd_grant ? snp_rd_slot : snp_rd_slot_reg;

  // WRITEBACK RAM PORTS
  assign ram_wr_en   = !rdo_empty;
  assign ram_wr_addr = {rdo_head_slot, rdo_beat_reg};
  assign ram_wr_data = {wr_check, wr_word};
  assign ram_rd_en   = rd_en;
  assign ram_rd_addr = rd_addr;

  // READ PIPELINE
  reg [MB_INDEX_W-1:0] p1_wb_reg;
  reg                  p1_beat_reg;
  reg [SNP_SLOT_W-1:0] p1_slot_reg;
  reg [MB_INDEX_W-1:0] p2_wb_reg;
  reg                  p2_beat_reg;
  reg [SNP_SLOT_W-1:0] p2_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= rd_en;
      p2_valid_reg <= p1_valid_reg;
      p3_valid_reg <= p2_valid_reg;
    end
  end

  always @(posedge clk) begin
    p1_snoop_reg <= p0_snoop;
    p1_wb_reg    <= p0_wb;
    p1_beat_reg  <= p0_beat;
    p1_slot_reg  <= p0_slot;
    p2_snoop_reg <= p1_snoop_reg;
    p2_wb_reg    <= p1_wb_reg;
    p2_beat_reg  <= p1_beat_reg;
    p2_slot_reg  <= p1_slot_reg;
  end

  // ECC CHECK
  wire [ RFA_WB_DATA_W-1:0] rd_fixed;
  wire [RFA_WB_CHECK_W-1:0] rd_syndrome;
  wire                      rd_single;
  wire                      rd_double;

  rfa_secded_dec #(
      .DATA_W (RFA_WB_DATA_W),
      .CHECK_W(RFA_WB_CHECK_W)
  ) u_wb_dec (
      .data_in   (ram_rd_data[RFA_WB_DATA_W-1:0]),
      .check_in  (ram_rd_data[WB_ROW_W-1:RFA_WB_DATA_W]),
      .data_out  (rd_fixed),
      .syndrome  (rd_syndrome),
      .single_err(rd_single),
      .double_err(rd_double)
  );

  reg [    MB_INDEX_W-1:0] p3_wb_reg;
  reg                      p3_beat_reg;
  reg [    SNP_SLOT_W-1:0] p3_slot_reg;
  reg [    RFA_BEAT_W-1:0] p3_data_reg;
  reg [     BEAT_GRAN-1:0] p3_poison_reg;
  reg                      p3_ce_reg;
  reg                      p3_ue_reg;
  reg [RFA_WB_CHECK_W-1:0] p3_syndrome_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p3_ce_reg <= 1'b0;
      p3_ue_reg <= 1'b0;
    end else begin
      p3_ce_reg <= p2_valid_reg && rd_single;
      p3_ue_reg <= p2_valid_reg && rd_double;
    end
  end

  // An uncorrectable beat goes out with all four granules poisoned.
  always @(posedge clk) begin
    p3_snoop_reg    <= p2_snoop_reg;
    p3_wb_reg       <= p2_wb_reg;
    p3_beat_reg     <= p2_beat_reg;
    p3_slot_reg     <= p2_slot_reg;
    p3_data_reg     <= rd_fixed[RFA_BEAT_W-1:0];
    p3_poison_reg   <= rd_fixed[RFA_BEAT_W+:BEAT_GRAN] | {BEAT_GRAN{rd_double}};
    p3_syndrome_reg <= rd_syndrome;
  end

  assign dec_snp_valid   = p3_valid_reg && p3_snoop_reg;
  assign dec_snp_slot    = p3_slot_reg;
  assign dec_beat        = p3_beat_reg;
  assign dec_data        = p3_data_reg;
  assign dec_poison      = p3_poison_reg;

  assign co_ce           = p3_ce_reg;
  assign co_ue           = p3_ue_reg;
  assign co_err_syndrome = p3_syndrome_reg;
  assign co_err_row      = {{(RFA_MB_W - MB_INDEX_W) {1'b0}}, p3_wb_reg, p3_beat_reg};

  // DIRECT WRITEBACK SOURCE
  // A line that arrives at an empty read-out queue starts from the cache's data register,
  // and its beat 1 follows from the queue head while the RAM still takes beat 0.
  wire [MB_INDEX_W-1:0] direct_slot = rdo_empty ? arrive_slot : rdo_head_slot;
  wire direct_dirty = rdo_empty ? ca_rdo_dirty : rdo_head_dirty;
  reg [RFA_WB_DATA_W-1:0] direct_word;

  always @(*) begin
    if (direct_beat1_reg) begin
      direct_word = {rdo_head_poison[BEAT_GRAN+:BEAT_GRAN], rdo_head_data[RFA_BEAT_W+:RFA_BEAT_W]};
    end else if (rdo_empty) begin
      direct_word = {ca_rdo_poison[0+:BEAT_GRAN], ca_rdo_data[0+:RFA_BEAT_W]};
    end else begin
      direct_word = {rdo_head_poison[0+:BEAT_GRAN], rdo_head_data[0+:RFA_BEAT_W]};
    end
  end

  // M_HREQ FLIT
  wire                  wb_beat_out = p3_valid_reg && !p3_snoop_reg;
  reg  [RFA_HREQ_W-1:0] flit_next;

  always @(*) begin
    flit_next = {RFA_HREQ_W{1'b0}};
    if (direct_start || direct_beat1_reg) begin
      flit_next[RFA_HREQ_TYPE_LSB+:HREQ_TYPE_W] = RFA_HREQ_WRITEBACK;
      flit_next[RFA_HREQ_TAG_LSB+:RFA_MB_W]     = {{(RFA_MB_W - MB_INDEX_W) {1'b0}}, direct_slot};
      flit_next[RFA_HREQ_LINE_LSB+:RFA_LINE_W]  = line_reg[direct_slot];
      flit_next[RFA_HREQ_DIRTY_LSB]             = direct_dirty;
      flit_next[RFA_HREQ_BEAT_LSB]              = direct_beat1_reg;
      flit_next[RFA_HREQ_DATA_LSB+:RFA_BEAT_W]  = direct_word[RFA_BEAT_W-1:0];
      flit_next[RFA_HREQ_POISON_LSB+:BEAT_GRAN] = direct_word[RFA_BEAT_W+:BEAT_GRAN];
    end else if (wb_beat_out) begin
      flit_next[RFA_HREQ_TYPE_LSB+:HREQ_TYPE_W] = RFA_HREQ_WRITEBACK;
      flit_next[RFA_HREQ_TAG_LSB+:RFA_MB_W]     = {{(RFA_MB_W - MB_INDEX_W) {1'b0}}, p3_wb_reg};
      flit_next[RFA_HREQ_LINE_LSB+:RFA_LINE_W]  = line_reg[p3_wb_reg];
      flit_next[RFA_HREQ_DIRTY_LSB]             = dirty_reg[p3_wb_reg];
      flit_next[RFA_HREQ_BEAT_LSB]              = p3_beat_reg;
      flit_next[RFA_HREQ_DATA_LSB+:RFA_BEAT_W]  = p3_data_reg;
      flit_next[RFA_HREQ_POISON_LSB+:BEAT_GRAN] = p3_poison_reg;
    end else begin
      flit_next[RFA_HREQ_TYPE_LSB+:HREQ_TYPE_W] = RFA_HREQ_ACQUIRE;
      flit_next[RFA_HREQ_TAG_LSB+:RFA_MB_W]     = {{(RFA_MB_W - MB_INDEX_W) {1'b0}}, acq_tag};
      flit_next[RFA_HREQ_LINE_LSB+:RFA_LINE_W]  = acq_line;
      flit_next[RFA_HREQ_CREDIT_LSB]            = acq_credit_flag;
    end
  end

  wire [RFA_HREQ_PAR_W-1:0] par_next;

  rfa_parity_gen #(
      .W(RFA_HREQ_W)
  ) u_hreq_par (
      .data(flit_next),
      .par (par_next)
  );

  reg out_valid_reg;
  reg [RFA_HREQ_W-1:0] out_flit_reg;
  reg [RFA_HREQ_PAR_W-1:0] out_par_reg;
  wire out_load = wb_beat_out || acq_commit || direct_start || direct_beat1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= out_load;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_flit_reg <= flit_next;
      out_par_reg  <= par_next;
    end
  end

  assign m_hreq_valid = out_valid_reg;
  assign m_hreq_flit  = out_flit_reg;
  assign m_hreq_par   = out_par_reg;

  // SLOT UPDATE
  always @(posedge clk) begin : p_slot_update
    integer i;
    for (i = 0; i < NUM_SLOT; i = i + 1) begin
      if (!rst_n) begin
        state_reg[i]    <= WB_FREE;
        rdo_pend_reg[i] <= 1'b0;
        lose_reg[i]     <= 1'b0;
        dirty_reg[i]    <= 1'b0;
      end else begin
        if (wb_alloc && (wb_alloc_slot == i[MB_INDEX_W-1:0])) begin
          state_reg[i]    <= WB_RDO;
          rdo_pend_reg[i] <= !wb_alloc_rdo_now;
          lose_reg[i]     <= 1'b0;
          dirty_reg[i]    <= 1'b0;
        end else if (wb_yield_alloc && (wb_yield_slot == i[MB_INDEX_W-1:0])) begin
          state_reg[i]    <= WB_RDO;
          rdo_pend_reg[i] <= 1'b0;
          lose_reg[i]     <= 1'b1;
          dirty_reg[i]    <= 1'b0;
        end else begin
          if (wb_rdo_start && (wb_rdo_start_slot == i[MB_INDEX_W-1:0])) begin
            rdo_pend_reg[i] <= 1'b1;
          end else if (wb_rdo_ack[i]) begin
            rdo_pend_reg[i] <= 1'b0;
          end

          if (rdo_pop && (rdo_head_slot == i[MB_INDEX_W-1:0])) begin
            state_reg[i] <= head_sent_reg ? WB_SENT : WB_READY;
            dirty_reg[i] <= rdo_head_dirty;
          end else if (wb_start && (wb_start_slot == i[MB_INDEX_W-1:0])) begin
            state_reg[i] <= WB_SEND;
          end else if (wb_beat1_reg && (wb_send_slot_reg == i[MB_INDEX_W-1:0])) begin
            state_reg[i] <= WB_SENT;
          end else if (wb_ack && (wb_ack_slot == i[MB_INDEX_W-1:0])) begin
            state_reg[i] <= WB_FREE;
          end
        end
      end
    end
  end

  always @(posedge clk) begin : p_slot_fields
    integer i;
    for (i = 0; i < NUM_SLOT; i = i + 1) begin
      if (wb_alloc && (wb_alloc_slot == i[MB_INDEX_W-1:0])) begin
        line_reg[i] <= wb_alloc_line;
        set_reg[i]  <= wb_alloc_set;
        way_reg[i]  <= wb_alloc_way;
      end else if (wb_yield_alloc && (wb_yield_slot == i[MB_INDEX_W-1:0])) begin
        line_reg[i] <= wb_yield_line;
        set_reg[i]  <= wb_yield_set;
        way_reg[i]  <= wb_yield_way;
      end
    end
  end

endmodule
