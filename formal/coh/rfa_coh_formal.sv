// Formal wrapper for rfa_coh: a held snoop is answered within its bound.
`include "rfa_widths.vh"
module rfa_coh_formal #(
    parameter integer NUM_MB       = 2,
    parameter integer NUM_SNP_SLOT = 2,
    parameter integer SLOT_W       = $clog2(NUM_SNP_SLOT),
    parameter integer CREDITS      = 2,
    parameter integer TIMEOUT_W    = 24,
    parameter integer SNOOP_KIND_W = 3,
    parameter integer HOME_TYPE_W  = 2,
    parameter integer HOLD_WAIT    = 3,
    parameter integer READY_WAIT   = 2,
    parameter integer DATA_WAIT    = 3,
    parameter integer CREDIT_WAIT  = 3,
    parameter integer ANSWER_BOUND = 29,
    parameter integer WB_WAIT_LIMIT = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [TIMEOUT_W-1:0] cfg_miss_timeout,
    input wire m_hreq_credit,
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
  localparam integer LINE_KEEP = 3;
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
      .TIMEOUT_W     (TIMEOUT_W),
      .WB_WAIT_LIMIT (WB_WAIT_LIMIT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_miss_timeout(cfg_miss_timeout),
      .m_hreq_valid(m_hreq_valid),
      .m_hreq_flit(m_hreq_flit),
      .m_hreq_par(m_hreq_par),
      .m_hreq_credit(m_hreq_credit),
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
  localparam [STATE_W-1:0] SS_FREE = 0;
  localparam [STATE_W-1:0] SS_LOOK = 2;
  localparam [STATE_W-1:0] SS_HOLD = 5;
  localparam [STATE_W-1:0] SS_RDO = 6;
  localparam [STATE_W-1:0] SS_ANSWER = 7;
  localparam integer AGE_W = $clog2(ANSWER_BOUND + 2);
  localparam integer WAIT_W = 4;
  localparam integer CREDIT_W = $clog2(CREDITS + 1);

  // FOLLOWED SNOOP SLOT
  // A register without reset or initial value starts anywhere and then holds, so the
  // solver chooses the slot.
  reg [SLOT_W-1:0] sym_slot;
  always @(posedge clk) sym_slot <= sym_slot;

  wire [STATE_W-1:0] sym_state = u_dut.u_snp.state_reg[sym_slot];
  wire [STATE_W-1:0] sym_state_next = u_dut.u_snp.state_next[sym_slot];
  wire sym_hold_sent = u_dut.u_snp.hold_sent_reg[sym_slot];
  wire [RFA_SET_W-1:0] sym_set = u_dut.u_snp.set_reg[sym_slot];
  wire [RFA_WAY_W-1:0] sym_way = u_dut.u_snp.way_reg[sym_slot];
  wire [RFA_MB_W:0] sym_dest = {1'b1, {(RFA_MB_W - SLOT_W) {1'b0}}, sym_slot};
  wire hold_start = rst_n && (sym_state == SS_LOOK) && (sym_state_next == SS_HOLD);

  // FILLS OUTSTANDING AT THE HOLD
  // Only a miss buffer that was on the followed way when the tag stage answered the snoop
  // can excuse a wait for its fill. A buffer allocated on the way later excuses nothing.
  reg  [NUM_MB-1:0] hold_fill_reg;
  reg  [NUM_MB-1:0] fill_at_lookup;
  wire [NUM_MB-1:0] mb_free = u_dut.u_mb.mb_free_vec;

  always @(*) begin : p_fill_at_lookup
    integer i;
    for (i = 0; i < NUM_MB; i = i + 1) begin
      fill_at_lookup[i] = (!mb_free[i] && (u_dut.u_mb.mb_set_reg[i] == ca_snp_set)
                           && (u_dut.u_mb.mb_way_reg[i] == ca_snp_way))
                       || (ca_mb_alloc && (u_dut.alloc_slot == i) && (ca_mb_set == ca_snp_set)
                           && (ca_mb_way == ca_snp_way));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) hold_fill_reg <= {NUM_MB{1'b0}};
    else if (hold_start) hold_fill_reg <= fill_at_lookup;
    else hold_fill_reg <= hold_fill_reg & ~mb_free;
  end

  // NEIGHBOUR LATENCIES
  // Each wait counter stops at its allowance. A cycle in which a neighbour is later than
  // that is charged to the neighbour and does not age the hold, and so is a cycle in which
  // the read-out waits for a miss buffer that was already filling the way at the lookup.
  reg  [  WAIT_W-1:0] done_wait_reg;
  reg  [  WAIT_W-1:0] ready_wait_reg;
  reg  [  WAIT_W-1:0] data_wait_reg;
  reg                 data_due_reg;
  reg  [  WAIT_W-1:0] credit_wait_reg;
  wire [CREDIT_W-1:0] credit_count = u_dut.u_snp.u_snprsp_tx.credit_count;
  wire                done_wanted = (sym_state == SS_HOLD) && sym_hold_sent;
  wire                ready_wanted = co_rdo_valid && !ca_rdo_ready;
  wire                credit_wanted = (credit_count == {CREDIT_W{1'b0}}) && !m_snprsp_credit;
  wire                sym_rdo_issue = co_rdo_valid && ca_rdo_ready && (co_rdo_dest == sym_dest);
  wire                sym_data = ca_rdo_data_valid && (ca_rdo_dest == sym_dest);
  wire                sym_done = tr_hold_done_valid && (tr_hold_done_set == sym_set)
                                 && (tr_hold_done_way == sym_way);

  always @(posedge clk) begin
    if (!rst_n) begin
      done_wait_reg   <= {WAIT_W{1'b0}};
      ready_wait_reg  <= {WAIT_W{1'b0}};
      data_wait_reg   <= {WAIT_W{1'b0}};
      data_due_reg    <= 1'b0;
      credit_wait_reg <= {WAIT_W{1'b0}};
    end else begin
      if (!done_wanted) done_wait_reg <= {WAIT_W{1'b0}};
      else if (done_wait_reg < HOLD_WAIT - 1) done_wait_reg <= done_wait_reg + 1'b1;

      if (!ready_wanted) ready_wait_reg <= {WAIT_W{1'b0}};
      else if (ready_wait_reg < READY_WAIT - 1) ready_wait_reg <= ready_wait_reg + 1'b1;

      if (!credit_wanted) credit_wait_reg <= {WAIT_W{1'b0}};
      else if (credit_wait_reg < CREDIT_WAIT - 1) credit_wait_reg <= credit_wait_reg + 1'b1;

      if (sym_rdo_issue) begin
        data_due_reg  <= 1'b1;
        data_wait_reg <= {WAIT_W{1'b0}};
      end else if (sym_data) begin
        data_due_reg <= 1'b0;
      end else if (data_due_reg && (data_wait_reg < DATA_WAIT - 1)) begin
        data_wait_reg <= data_wait_reg + 1'b1;
      end
    end
  end

  wire late_done = done_wanted && (done_wait_reg == HOLD_WAIT - 1) && !sym_done;
  wire late_ready = ready_wanted && (ready_wait_reg == READY_WAIT - 1);
  wire late_data = data_due_reg && (data_wait_reg == DATA_WAIT - 1) && !sym_data;
  wire late_credit = credit_wanted && (credit_wait_reg == CREDIT_WAIT - 1);

  // A writeback turn at the read-out limit waits for room in the read-out data queue, which
  // frees only when the cache returns the writeback lines it took. A cycle in which that
  // turn waits and the oldest line is later than DATA_WAIT is charged to the cache.
  reg  [  WAIT_W-1:0] line_wait_reg;
  wire                line_back = ca_rdo_data_valid && !ca_rdo_dest[RFA_MB_W];
  wire                line_wanted = (u_dut.u_wb.rdo_inflight_reg != '0) && !line_back;

  always @(posedge clk) begin
    if (!rst_n || !line_wanted) line_wait_reg <= {WAIT_W{1'b0}};
    else if (line_wait_reg < DATA_WAIT - 1) line_wait_reg <= line_wait_reg + 1'b1;
  end

  wire late_room = u_dut.u_rdo.rdo_wb_due && !co_rdo_valid && !u_dut.wb_rdo_room
                   && line_wanted && (line_wait_reg == DATA_WAIT - 1);
  wire late_fill = (sym_state == SS_RDO) && u_dut.u_snp.rdo_pend_reg[sym_slot]
                   && (|(hold_fill_reg & ~mb_free));
  wire excused = late_done || late_ready || late_data || late_credit || late_fill || late_room;

  // HOLD AGE
  // The age runs from the first cycle of the hold to the cycle the slot is free again.
  reg followed_reg;
  reg [AGE_W-1:0] age_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      followed_reg <= 1'b0;
      age_reg      <= {AGE_W{1'b0}};
    end else if (hold_start) begin
      followed_reg <= 1'b1;
      age_reg      <= {AGE_W{1'b0}};
    end else if (followed_reg && (sym_state == SS_FREE)) begin
      followed_reg <= 1'b0;
    end else if (followed_reg && !excused && (age_reg != {AGE_W{1'b1}})) begin
      age_reg <= age_reg + 1'b1;
    end
  end

  // ENVIRONMENT
  // Snoops arrive only with a free slot, the home node sends on s_hgnt only with a credit,
  // and it returns no credit it is not owed. The cache takes a miss only after co_mb_ok and never in two cycles in a row, and
  // returns a writeback line only for a read-out it took, in order, because the acquire
  // and writeback queues hold each buffer and slot once. Lines sent to snoop slots and the
  // lines and ways of allocations are free, including a line for a snoop read-out the
  // cache never took and an allocation on the followed way while it is held.
  reg alloc_allowed_reg;
  reg [2:0] hgnt_credits_reg;  // home-side count of s_hgnt credits
  wire rdo_take = co_rdo_valid && ca_rdo_ready && !co_rdo_dest[RFA_MB_W];
  wire rdo_back = ca_rdo_data_valid && !ca_rdo_dest[RFA_MB_W];
  reg [RFA_MB_W:0] rdo_dest_reg[0:1];
  reg [1:0] rdo_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_allowed_reg <= 1'b0;
      rdo_count_reg     <= 2'd0;
      hgnt_credits_reg  <= RFA_HGNT_CREDITS[2:0];
    end else begin
      hgnt_credits_reg  <= hgnt_credits_reg - {2'd0, s_hgnt_valid} + {2'd0, s_hgnt_credit};
      alloc_allowed_reg <= co_mb_ok && !ca_mb_alloc;
      rdo_count_reg     <= rdo_count_reg + {1'b0, rdo_take} - {1'b0, rdo_back};
      if (rdo_back) rdo_dest_reg[0] <= rdo_dest_reg[1];
      if (rdo_take) begin
        if (rdo_count_reg == (rdo_back ? 2'd1 : 2'd0)) rdo_dest_reg[0] <= co_rdo_dest;
        else rdo_dest_reg[1] <= co_rdo_dest;
      end
    end
  end


  always @(*) begin
    if (rst_n) begin
      assume (!s_snp_valid || (|u_dut.u_snp.slot_free));
      assume (!m_snprsp_credit || (credit_count < CREDITS));
      assume (!m_hreq_credit || (u_dut.u_wb.credit_count < CREDITS));
      assume (!s_hgnt_valid || (hgnt_credits_reg != 3'd0));
      assume (!ca_mb_alloc || alloc_allowed_reg);
      assume (!rdo_back || ((rdo_count_reg != 2'd0) && (ca_rdo_dest == rdo_dest_reg[0])));
    end
  end

  // PROPERTIES
  always @(*) begin
    if (started && rst_n) begin
      a_hold_answered : assert (!followed_reg || (age_reg <= ANSWER_BOUND));
      a_line_after_readout :
      assert (!((sym_state == SS_RDO) && (sym_state_next == SS_ANSWER))
              || (data_due_reg && sym_data));
    end
  end

endmodule
