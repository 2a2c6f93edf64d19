// Assertions for rfa_coh_wb.
`include "rfa_widths.vh"
module rfa_coh_wb_sva #(
    parameter integer NUM_MB       = 16,
    parameter integer MB_INDEX_W   = 4,
    parameter integer UNSENT_W     = 5,
    parameter integer HREQ_CREDITS = 4,
    parameter integer HREQ_CNT_W   = 3
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  rdo_push,
    input wire                  rdo_full,
    input wire                  wb_start,
    input wire                  wb_beat1_reg,
    input wire                  snp_rd_grant,
    input wire                  snp_beat1_reg,
    input wire                  acq_commit,
    input wire                  m_hreq_valid,
    input wire [ `RFA_MB_W+2:0] m_hreq_head,      // {beat, tag, type}
    input wire [    NUM_MB-1:0] wb_free,
    input wire                  wb_alloc,
    input wire [MB_INDEX_W-1:0] wb_alloc_slot,
    input wire                  wb_yield_alloc,
    input wire [MB_INDEX_W-1:0] wb_yield_slot,
    input wire [  UNSENT_W-1:0] unsent,
    input wire                  resend_wait,
    input wire                  direct_start,
    input wire                  rdo_empty,
    input wire                  rdo_beat_reg,
    input wire                  rdo_pop,
    input wire                  head_sent_reg,
    input wire                  acq_valid,
    input wire                  acq_credit_flag,
    input wire                  acq_owed_reg,
    input wire                  wb_owed_reg,
    input wire [    NUM_MB-1:0] wb_sent,
    input wire                  rdo_slot_waits,
    input wire                  credit_send,
    input wire [HREQ_CNT_W-1:0] credit_count
);

  localparam integer WAIT_W = 8;
  localparam integer RESEND_W = 5;
  localparam integer CALM_W = 4;
  localparam [CALM_W-1:0] CALM_CYCLES = 8;
  localparam [WAIT_W-1:0] HEAD_WAIT = 6;  // at the head with no resend sent meanwhile
  localparam [WAIT_W-1:0] RESEND_WAIT = (HREQ_CREDITS >= 4) ? 2 : 3;  // per resend sent

  // READ-OUT QUEUE
  a_rdo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rdo_push |-> !rdo_full);

  // A writeback line comes back only to a slot whose read-out was taken, because the
  // ready queue holds each slot once.
  a_rdo_line_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rdo_push |-> rdo_slot_waits);

  // RAM READ PORT
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {wb_start, wb_beat1_reg, snp_rd_grant, snp_beat1_reg}
  ));

  a_acquire_not_between_beats :
  assert property (@(posedge clk) disable iff (!rst_n) acq_commit |-> !wb_beat1_reg && !wb_start);

  // ARBITRATION
  // No writeback starts while a resend waits, and the backlog limit of four leaves room
  // for one acknowledge and one yield take already decided.
  a_resend_before_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) resend_wait |-> !wb_start && !direct_start);

  // An owed first acquire goes before the next writeback start, and only one kind is owed.
  a_owed_acquire_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acq_owed_reg && acq_valid && !acq_credit_flag) |-> !direct_start && !wb_start);

  a_owed_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(acq_owed_reg && wb_owed_reg));

  // The first queue pops only on a first acquire's commit, which clears the turn.
  a_owed_head :
  assert property (@(posedge clk) disable iff (!rst_n) acq_owed_reg |-> acq_valid);

  // FIRST ACQUIRE AT THE HEAD
  // A first acquire seen at the head of its queue stays there, behind any resends, until
  // a first acquire commits. The wait bound holds only with every m_hreq credit back in
  // the cycle after its flit, so it is armed when the credit count has matched that of
  // such a home for CALM_CYCLES before the head and matches it all through the wait.
  wire first_wait = acq_valid && !acq_credit_flag;
  wire first_commit = acq_commit && !acq_credit_flag;
  wire resend_commit = acq_commit && acq_credit_flag;
  wire any_start = wb_start || direct_start;
  reg head_seen_reg;
  wire head_waits = first_wait || head_seen_reg;
  wire head_begins = head_waits && !head_seen_reg;
  reg [1:0] passes_reg;
  reg [WAIT_W-1:0] wait_reg;
  reg [RESEND_W-1:0] resends_reg;
  reg [HREQ_CNT_W-1:0] prompt_count_reg;
  reg hreq_valid_reg;
  reg [CALM_W-1:0] calm_reg;
  reg armed_reg;
  wire on_time = (credit_count == prompt_count_reg);
  wire armed_now = on_time && (head_begins ? (calm_reg >= CALM_CYCLES) : armed_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      hreq_valid_reg   <= 1'b0;
      prompt_count_reg <= HREQ_CREDITS[HREQ_CNT_W-1:0];
      calm_reg         <= '0;
    end else begin
      hreq_valid_reg <= m_hreq_valid;
      prompt_count_reg <= prompt_count_reg - HREQ_CNT_W'(credit_send) + HREQ_CNT_W'(hreq_valid_reg);
      if (!on_time) calm_reg <= '0;
      else if (calm_reg < CALM_CYCLES) calm_reg <= calm_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || first_commit) begin
      head_seen_reg <= 1'b0;
      passes_reg    <= '0;
      wait_reg      <= '0;
      resends_reg   <= '0;
      armed_reg     <= 1'b0;
    end else if (head_waits) begin
      head_seen_reg <= 1'b1;
      armed_reg     <= armed_now;
      if (any_start && (passes_reg != '1)) passes_reg <= passes_reg + 1'b1;
      if (wait_reg != '1) wait_reg <= wait_reg + 1'b1;
      if (resend_commit && (resends_reg != '1)) resends_reg <= resends_reg + 1'b1;
    end
  end

  a_first_passed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_waits && any_start) |-> (passes_reg == '0));

  a_first_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_waits && armed_now) |-> (wait_reg <= HEAD_WAIT + RESEND_WAIT * WAIT_W'(resends_reg)));

  // DIRECT WRITEBACK
  // A direct start takes a writeback line entering an empty read-out queue or the queue head
  // in its beat-0 cycle, never snoop data, and the head is marked until its pop.
  a_direct_start_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      direct_start |-> (rdo_empty ? rdo_push : !rdo_beat_reg && !head_sent_reg));

  a_head_sent_not_popped :
  assert property (@(posedge clk) disable iff (!rst_n) !(direct_start && rdo_pop));

  // WB_ACK is taken only for a SENT slot, and the home can answer in the cycle after it
  // has beat 1, so the slot must be SENT from then on.
  a_sent_after_beat1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_hreq_valid && (m_hreq_head[1:0] == 2'd1) && m_hreq_head[`RFA_MB_W+2])
      |=> wb_sent[$past(
      m_hreq_head[MB_INDEX_W+1:2]
  )]);

  a_backlog_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) unsent <= 6);

  // SLOT ALLOCATION
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wb_alloc |-> wb_free[wb_alloc_slot]);

  a_yield_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wb_yield_alloc |-> wb_free[wb_yield_slot]);

  a_two_allocs_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wb_alloc && wb_yield_alloc) |-> (wb_alloc_slot != wb_yield_slot));

  // WRITEBACK BEATS
  // Beat 1 of a WRITEBACK is the flit right after beat 0, with the same tag.
  a_wb_beat1_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_hreq_valid && (m_hreq_head[1:0] == 2'd1) && !m_hreq_head[`RFA_MB_W+2])
      |=> m_hreq_valid && (m_hreq_head[1:0] == 2'd1) && m_hreq_head[`RFA_MB_W+2]
      && (m_hreq_head[`RFA_MB_W+1:2] == $past(
      m_hreq_head[`RFA_MB_W+1:2]
  )));

  // CORNERS
  c_wb_sent :
  cover property (@(posedge clk) disable iff (!rst_n) m_hreq_valid && (m_hreq_head[1:0] == 2'd1));

  c_snoop_read :
  cover property (@(posedge clk) disable iff (!rst_n) snp_rd_grant);

  c_first_wait_armed :
  cover property (@(posedge clk) disable iff (!rst_n) first_commit && armed_now && (wait_reg > 0));

  c_first_passed :
  cover property (@(posedge clk) disable iff (!rst_n) first_commit && (passes_reg == 2'd1));

endmodule

bind rfa_coh_wb rfa_coh_wb_sva #(
    .NUM_MB      (NUM_MB),
    .MB_INDEX_W  (MB_INDEX_W),
    .UNSENT_W    (UNSENT_W),
    .HREQ_CREDITS(HREQ_CREDITS),
    .HREQ_CNT_W  (HREQ_CNT_W)
) u_rfa_coh_wb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rdo_push(rdo_push),
    .rdo_full(rdo_full),
    .wb_start(wb_start),
    .wb_beat1_reg(wb_beat1_reg),
    .snp_rd_grant(snp_rd_grant),
    .snp_beat1_reg(snp_beat1_reg),
    .acq_commit(acq_commit),
    .m_hreq_valid(m_hreq_valid),
    .m_hreq_head({m_hreq_flit[RFA_HREQ_BEAT_LSB], m_hreq_flit[RFA_HREQ_TAG_LSB+RFA_MB_W-1:0]}),
    .wb_free(wb_free),
    .wb_alloc(wb_alloc),
    .wb_alloc_slot(wb_alloc_slot),
    .wb_yield_alloc(wb_yield_alloc),
    .wb_yield_slot(wb_yield_slot),
    .unsent(unsent_reg),
    .resend_wait(resend_wait),
    .direct_start(direct_start),
    .rdo_empty(rdo_empty),
    .rdo_beat_reg(rdo_beat_reg),
    .rdo_pop(rdo_pop),
    .head_sent_reg(head_sent_reg),
    .acq_valid(acq_valid),
    .acq_credit_flag(acq_credit_flag),
    .acq_owed_reg(acq_owed_reg),
    .wb_owed_reg(wb_owed_reg),
    .wb_sent(sent_vec),
    .rdo_slot_waits((state_reg[ca_rdo_dest[MB_INDEX_W-1:0]] == WB_RDO)
                    && !rdo_pend_reg[ca_rdo_dest[MB_INDEX_W-1:0]]),
    .credit_send(credit_send),
    .credit_count(credit_count)
);
