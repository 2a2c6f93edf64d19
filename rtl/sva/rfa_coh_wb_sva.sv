// Assertions for rfa_coh_wb.
`include "rfa_widths.vh"
module rfa_coh_wb_sva #(
    parameter integer NUM_MB     = 16,
    parameter integer MB_INDEX_W = 4,
    parameter integer UNSENT_W   = 5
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
    input wire                  rdo_slot_waits
);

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

endmodule

bind rfa_coh_wb rfa_coh_wb_sva #(
    .NUM_MB    (NUM_MB),
    .MB_INDEX_W(MB_INDEX_W),
    .UNSENT_W  (UNSENT_W)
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
                    && !rdo_pend_reg[ca_rdo_dest[MB_INDEX_W-1:0]])
);
