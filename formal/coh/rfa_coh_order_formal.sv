// Formal wrapper for rfa_coh: acquire order and the resend bound.
`include "rfa_widths.vh"
module rfa_coh_order_formal #(
    parameter integer NUM_MB       = 2,
    parameter integer MB_INDEX_W   = (NUM_MB > 1) ? $clog2(NUM_MB) : 1,
    parameter integer NUM_SNP_SLOT = 2,
    parameter integer CREDITS      = 4,
    parameter integer TIMEOUT_W    = 24,
    parameter integer SNOOP_KIND_W = 3,
    parameter integer HOME_TYPE_W  = 2,
    parameter integer RESEND_BOUND = 16
) (
    input wire clk,
    input wire rst_n,
    input wire [TIMEOUT_W-1:0] cfg_miss_timeout,
    input wire s_hgnt_valid,
    input wire [`RFA_HGNT_W-1:0] s_hgnt_flit,
    input wire [`RFA_HGNT_PAR_W-1:0] s_hgnt_par,
    input wire s_snp_valid,
    input wire [`RFA_SNP_W-1:0] s_snp_flit,
    input wire [`RFA_SNP_PAR_W-1:0] s_snp_par,
    input wire m_snprsp_credit,
    input wire [`RFA_LINE_W-1:0] tr_miss_line,
    input wire ca_mb_alloc,
    input wire [`RFA_SET_W-1:0] ca_mb_set,
    input wire [`RFA_WAY_W-1:0] ca_mb_way,
    input wire [`RFA_LINE_W-1:0] ca_mb_line,
    input wire ca_vic_valid,
    input wire [`RFA_LINE_W-1:0] ca_vic_line,
    input wire ca_fill_ready,
    input wire ca_rdo_ready,
    input wire ca_rdo_data_valid,
    input wire [`RFA_MB_W:0] ca_rdo_dest,
    input wire ca_rdo_dirty,
    input wire [SNOOP_KIND_W-1:0] ca_snp_kind,
    input wire [`RFA_SET_W-1:0] ca_snp_set,
    input wire [`RFA_WAY_W-1:0] ca_snp_way,
    input wire ca_yld_valid,
    input wire [`RFA_SET_W-1:0] ca_yld_set,
    input wire [`RFA_WAY_W-1:0] ca_yld_way,
    input wire [`RFA_LINE_W-1:0] ca_yld_line,
    input wire tr_hold_done_valid,
    input wire [`RFA_SET_W-1:0] tr_hold_done_set,
    input wire [`RFA_WAY_W-1:0] tr_hold_done_way
);

  `include "rfa_defs.vh"

  wire m_hreq_valid;
  wire [`RFA_HREQ_W-1:0] m_hreq_flit;
  wire [`RFA_HREQ_PAR_W-1:0] m_hreq_par;
  reg m_hreq_credit_reg;
  wire s_hgnt_credit;
  wire s_snp_credit;
  wire m_snprsp_valid;
  wire [`RFA_SNPRSP_W-1:0] m_snprsp_flit;
  wire [`RFA_SNPRSP_PAR_W-1:0] m_snprsp_par;
  wire co_mb_ok;
  wire co_fill_valid;
  wire [`RFA_SET_W-1:0] co_fill_set;
  wire [`RFA_WAY_W-1:0] co_fill_way;
  wire co_fill_beat;
  wire [`RFA_BEAT_W-1:0] co_fill_data;
  wire [`RFA_BEAT_W/`RFA_GRAN_W-1:0] co_fill_poison;
  wire co_rdo_valid;
  wire [`RFA_SET_W-1:0] co_rdo_set;
  wire [`RFA_WAY_W-1:0] co_rdo_way;
  wire [`RFA_MB_W:0] co_rdo_dest;
  wire co_rdo_lose;
  wire co_snp_valid;
  wire [`RFA_LINE_W-1:0] co_snp_line;
  wire co_yld_ready;
  wire co_hold_valid;
  wire [`RFA_SET_W-1:0] co_hold_set;
  wire [`RFA_WAY_W-1:0] co_hold_way;
  wire co_tmo_valid;
  wire [`RFA_SET_W-1:0] co_tmo_set;
  wire [`RFA_WAY_W-1:0] co_tmo_way;
  wire co_tmo;
  wire co_home_err;
  wire co_home_err_chan;
  wire co_home_err_kind;
  wire [HOME_TYPE_W-1:0] co_home_err_type;
  wire co_home_err_beat;
  wire [`RFA_SNP_ID_W-1:0] co_home_err_id;
  wire co_ce;
  wire co_ue;
  wire [`RFA_WB_CHECK_W-1:0] co_err_syndrome;
  wire [`RFA_MB_W:0] co_err_row;

  // DATA AND LINE TIES
  // Flit data and the upper line bits take no part in the properties, so they are tied to
  // zero at the unit's ports, which removes the registers that carry them.
  localparam integer LINE_KEEP = 2;
  wire [`RFA_HGNT_W-1:0] hgnt_flit_tied = s_hgnt_flit & ~({`RFA_BEAT_W{1'b1}} << RFA_HGNT_DATA_LSB);
  wire [`RFA_SNP_W-1:0] snp_flit_tied = {
    {(`RFA_SNP_W - RFA_SNP_LINE_LSB - LINE_KEEP) {1'b0}}, s_snp_flit[RFA_SNP_LINE_LSB+LINE_KEEP-1:0]
  };
  wire [`RFA_LINE_W-1:0] tr_miss_line_tied = {{(`RFA_LINE_W - LINE_KEEP) {1'b0}}, tr_miss_line[LINE_KEEP-1:0]};
  wire [`RFA_LINE_W-1:0] ca_mb_line_tied = {{(`RFA_LINE_W - LINE_KEEP) {1'b0}}, ca_mb_line[LINE_KEEP-1:0]};
  wire [`RFA_LINE_W-1:0] ca_vic_line_tied = {{(`RFA_LINE_W - LINE_KEEP) {1'b0}}, ca_vic_line[LINE_KEEP-1:0]};
  wire [`RFA_LINE_W-1:0] ca_yld_line_tied = {{(`RFA_LINE_W - LINE_KEEP) {1'b0}}, ca_yld_line[LINE_KEEP-1:0]};

  rfa_coh #(
      .HREQ_CREDITS  (CREDITS),
      .SNPRSP_CREDITS(CREDITS),
      .NUM_MB        (NUM_MB),
      .NUM_SNP_SLOT  (NUM_SNP_SLOT),
      .TIMEOUT_W     (TIMEOUT_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_miss_timeout(cfg_miss_timeout),
      .m_hreq_valid(m_hreq_valid),
      .m_hreq_flit(m_hreq_flit),
      .m_hreq_par(m_hreq_par),
      .m_hreq_credit(m_hreq_credit_reg),
      .s_hgnt_valid(s_hgnt_valid),
      .s_hgnt_flit(hgnt_flit_tied),
      .s_hgnt_par(s_hgnt_par),
      .s_hgnt_credit(s_hgnt_credit),
      .s_snp_valid(s_snp_valid),
      .s_snp_flit(snp_flit_tied),
      .s_snp_par(s_snp_par),
      .s_snp_credit(s_snp_credit),
      .m_snprsp_valid(m_snprsp_valid),
      .m_snprsp_flit(m_snprsp_flit),
      .m_snprsp_par(m_snprsp_par),
      .m_snprsp_credit(m_snprsp_credit),
      .tr_miss_line(tr_miss_line_tied),
      .co_mb_ok(co_mb_ok),
      .ca_mb_alloc(ca_mb_alloc),
      .ca_mb_set(ca_mb_set),
      .ca_mb_way(ca_mb_way),
      .ca_mb_line(ca_mb_line_tied),
      .ca_vic_valid(ca_vic_valid),
      .ca_vic_line(ca_vic_line_tied),
      .co_fill_valid(co_fill_valid),
      .co_fill_set(co_fill_set),
      .co_fill_way(co_fill_way),
      .co_fill_beat(co_fill_beat),
      .co_fill_data(co_fill_data),
      .co_fill_poison(co_fill_poison),
      .ca_fill_ready(ca_fill_ready),
      .co_rdo_valid(co_rdo_valid),
      .co_rdo_set(co_rdo_set),
      .co_rdo_way(co_rdo_way),
      .co_rdo_dest(co_rdo_dest),
      .co_rdo_lose(co_rdo_lose),
      .ca_rdo_ready(ca_rdo_ready),
      .ca_rdo_data_valid(ca_rdo_data_valid),
      .ca_rdo_dest(ca_rdo_dest),
      .ca_rdo_data({`RFA_LINE_BYTES * 8{1'b0}}),
      .ca_rdo_poison({`RFA_NUM_BANK{1'b0}}),
      .ca_rdo_dirty(ca_rdo_dirty),
      .co_snp_valid(co_snp_valid),
      .co_snp_line(co_snp_line),
      .ca_snp_kind(ca_snp_kind),
      .ca_snp_set(ca_snp_set),
      .ca_snp_way(ca_snp_way),
      .ca_yld_valid(ca_yld_valid),
      .ca_yld_set(ca_yld_set),
      .ca_yld_way(ca_yld_way),
      .ca_yld_line(ca_yld_line_tied),
      .co_yld_ready(co_yld_ready),
      .co_hold_valid(co_hold_valid),
      .co_hold_set(co_hold_set),
      .co_hold_way(co_hold_way),
      .tr_hold_done_valid(tr_hold_done_valid),
      .tr_hold_done_set(tr_hold_done_set),
      .tr_hold_done_way(tr_hold_done_way),
      .co_tmo_valid(co_tmo_valid),
      .co_tmo_set(co_tmo_set),
      .co_tmo_way(co_tmo_way),
      .co_tmo(co_tmo),
      .co_home_err(co_home_err),
      .co_home_err_chan(co_home_err_chan),
      .co_home_err_kind(co_home_err_kind),
      .co_home_err_type(co_home_err_type),
      .co_home_err_beat(co_home_err_beat),
      .co_home_err_id(co_home_err_id),
      .co_ce(co_ce),
      .co_ue(co_ue),
      .co_err_syndrome(co_err_syndrome),
      .co_err_row(co_err_row)
  );

  // RESET AT START
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] MB_FREE = 0;
  localparam [STATE_W-1:0] MB_ACQ = 1;
  localparam [STATE_W-1:0] MB_RESEND = 6;
  localparam integer HGNT_CNT_W = 3;
  localparam integer WAIT_W = 6;

  // HOME NODE
  // The home returns each m_hreq credit in the cycle after its flit, as the resend bound
  // assumes, and sends on s_hgnt only with a credit. Everything else it sends is free.
  reg [HGNT_CNT_W-1:0] hgnt_credits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_hreq_credit_reg <= 1'b0;
      hgnt_credits_reg  <= RFA_HGNT_CREDITS[HGNT_CNT_W-1:0];
    end else begin
      m_hreq_credit_reg <= m_hreq_valid;
      hgnt_credits_reg  <= hgnt_credits_reg - {{(HGNT_CNT_W - 1) {1'b0}}, s_hgnt_valid}
                         + {{(HGNT_CNT_W - 1) {1'b0}}, s_hgnt_credit};
    end
  end

  // CACHE
  // The cache takes a miss only after co_mb_ok, never in two cycles in a row, and returns a
  // writeback line only for a read-out it took. Snoop lines and everything else are free.
  reg alloc_allowed_reg;

  always @(posedge clk) begin
    if (!rst_n) alloc_allowed_reg <= 1'b0;
    else alloc_allowed_reg <= co_mb_ok && !ca_mb_alloc;
  end

  // Writeback lines come back in the order their read-outs were taken.
  wire rdo_take = co_rdo_valid && ca_rdo_ready && !co_rdo_dest[RFA_MB_W];
  wire rdo_back = ca_rdo_data_valid && !ca_rdo_dest[RFA_MB_W];
  reg [RFA_MB_W:0] rdo_dest_reg[0:1];
  reg [1:0] rdo_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdo_count_reg <= 2'd0;
    end else begin
      rdo_count_reg <= rdo_count_reg + {1'b0, rdo_take} - {1'b0, rdo_back};
      if (rdo_back) rdo_dest_reg[0] <= rdo_dest_reg[1];
      if (rdo_take) begin
        if (rdo_count_reg == (rdo_back ? 2'd1 : 2'd0)) rdo_dest_reg[0] <= co_rdo_dest;
        else rdo_dest_reg[1] <= co_rdo_dest;
      end
    end
  end


  always @(*) begin
    if (rst_n) begin
      assume (!s_hgnt_valid || (hgnt_credits_reg != {HGNT_CNT_W{1'b0}}));
      assume (!ca_mb_alloc || alloc_allowed_reg);
      assume (!rdo_back || ((rdo_count_reg != 2'd0) && (ca_rdo_dest == rdo_dest_reg[0])));
      assume (!s_snp_valid || (|u_dut.u_snp.slot_free));
    end
  end

  // CLASS ORDER
  // older_reg[a][b] is set when b enters the class of a while a waits in it. An acquire is
  // sent only with no older buffer of its class waiting, and a first acquire only with no
  // resend waiting.
  wire [STATE_W-1:0] state[0:NUM_MB-1];
  reg [STATE_W-1:0] state_seen_reg[0:NUM_MB-1];
  reg [NUM_MB-1:0] older_reg[0:NUM_MB-1];
  reg [NUM_MB-1:0] in_class;

  genvar g;
  generate
    for (g = 0; g < NUM_MB; g = g + 1) begin : g_state
      assign state[g] = u_dut.u_mb.mb_state_reg[g];
    end
  endgenerate

  wire acq_commit = u_dut.acq_commit;
  wire [MB_INDEX_W-1:0] acq_tag = u_dut.acq_tag;
  wire acq_resend = u_dut.acq_credit_flag;
  wire [STATE_W-1:0] send_class = acq_resend ? MB_RESEND : MB_ACQ;
  wire send_fresh = !acq_resend && (state[acq_tag] != MB_ACQ);
  reg older_waiting;
  reg resend_waiting;
  reg [NUM_MB-1:0] older_now[0:NUM_MB-1];
  integer a;
  integer b;

  always @(posedge clk) begin
    for (a = 0; a < NUM_MB; a = a + 1) begin
      if (!rst_n) begin
        state_seen_reg[a] <= MB_FREE;
        older_reg[a]      <= {NUM_MB{1'b0}};
      end else begin
        state_seen_reg[a] <= state[a];
        older_reg[a]      <= older_now[a];
      end
    end
  end

  // A buffer that changes state forgets whom it was older than, and a buffer that enters
  // the state of one that stays is younger than it.
  always @(*) begin
    for (a = 0; a < NUM_MB; a = a + 1) begin
      for (b = 0; b < NUM_MB; b = b + 1) begin
        older_now[a][b] = ((state[a] == state_seen_reg[a]) && older_reg[a][b])
            || ((a != b) && (state[b] != state_seen_reg[b]) && (state[a] == state_seen_reg[a])
                && (state[b] == state[a]));
      end
    end
  end

  always @(*) begin
    older_waiting  = 1'b0;
    resend_waiting = 1'b0;
    for (a = 0; a < NUM_MB; a = a + 1) begin
      if (state[a] == MB_RESEND) resend_waiting = 1'b1;
      if ((a != acq_tag) && (state[a] == send_class)
          && (send_fresh || older_now[a][acq_tag])) begin
        older_waiting = 1'b1;
      end
    end
  end

  // RESEND BOUND
  // The wait counts from the CREDIT_GRANT on s_hgnt, the cycle before its take, to the
  // credited ACQUIRE_UNIQUE on m_hreq.
  reg [NUM_MB-1:0] pending_reg;
  reg [WAIT_W-1:0] wait_reg[0:NUM_MB-1];
  wire send_credited = m_hreq_valid && m_hreq_flit[RFA_HREQ_CREDIT_LSB]
                    && (m_hreq_flit[RFA_HREQ_TYPE_LSB+:2] == RFA_HREQ_ACQUIRE);
  wire [MB_INDEX_W-1:0] send_tag = m_hreq_flit[RFA_HREQ_TAG_LSB+:MB_INDEX_W];

  always @(posedge clk) begin
    for (a = 0; a < NUM_MB; a = a + 1) begin
      if (!rst_n) begin
        pending_reg[a] <= 1'b0;
        wait_reg[a]    <= '0;
      end else if (u_dut.credit_take && (u_dut.msg_slot == a)) begin
        pending_reg[a] <= 1'b1;
        wait_reg[a]    <= 2;
      end else if (send_credited && (send_tag == a)) begin
        pending_reg[a] <= 1'b0;
      end else if (pending_reg[a] && (wait_reg[a] != '1)) begin
        wait_reg[a] <= wait_reg[a] + 1'b1;
      end
    end
  end

  reg resend_late;

  always @(*) begin
    resend_late = 1'b0;
    for (a = 0; a < NUM_MB; a = a + 1) begin
      if (pending_reg[a] && (wait_reg[a] > RESEND_BOUND)) resend_late = 1'b1;
    end
  end

  // FIRST ACQUIRE TURN
  // A first acquire seen at the head of its queue stays there, behind any resends, until a
  // first acquire commits, and at most one writeback start passes it.
  wire first_wait = u_dut.u_wb.acq_valid && !acq_resend;
  wire first_commit = acq_commit && !acq_resend;
  wire any_start = u_dut.u_wb.wb_start || u_dut.u_wb.direct_start;
  reg head_seen_reg;
  reg passed_reg;

  always @(posedge clk) begin
    if (!rst_n || first_commit) begin
      head_seen_reg <= 1'b0;
      passed_reg    <= 1'b0;
    end else if (first_wait || head_seen_reg) begin
      head_seen_reg <= 1'b1;
      if (any_start) passed_reg <= 1'b1;
    end
  end

  // PROPERTIES
  always @(*) begin
    if (started && rst_n) begin
      a_acquire_in_class_order : assert (!acq_commit || !older_waiting);
      a_first_after_resends : assert (!acq_commit || acq_resend || !resend_waiting);
      a_message_not_held : assert (u_dut.u_grant.msg_count <= 1);
      a_resend_before_writeback :
      assert (!u_dut.u_wb.resend_wait || (!u_dut.u_wb.wb_start && !u_dut.u_wb.direct_start));
      a_backlog_bounded : assert (u_dut.u_wb.unsent_reg <= 6);
      a_free_owed_bounded :
      assert (!(u_dut.u_grant.beat_pop && u_dut.u_grant.msg_pop
                && (u_dut.u_grant.free_owed_reg == 2'd3)));
      a_resend_within_bound : assert (!resend_late);
      a_first_passed_once : assert (!((first_wait || head_seen_reg) && any_start && passed_reg));
    end
  end

endmodule
