// Assertions for rfa_coh.
`include "rfa_widths.vh"
module rfa_coh_sva #(
    parameter integer NUM_MB       = 16,
    parameter integer MB_INDEX_W   = 4,
    parameter integer RESEND_BOUND = 16,  // the specification's R
    parameter integer HREQ_CREDITS = 4
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          co_mb_ok,
    input wire                          ca_mb_alloc,
    input wire [       `RFA_LINE_W-1:0] ca_mb_line,
    input wire                          s_hgnt_valid,
    input wire                          hgnt_full,
    input wire                          grant_fill,
    input wire                          grant_vic_pend,
    input wire                          co_fill_valid,
    input wire                          ca_fill_ready,
    input wire [        `RFA_SET_W-1:0] co_fill_set,
    input wire [        `RFA_WAY_W-1:0] co_fill_way,
    input wire                          co_fill_beat,
    input wire                          co_rdo_valid,
    input wire                          ca_rdo_ready,
    input wire [           `RFA_MB_W:0] co_rdo_dest,
    input wire [        `RFA_SET_W-1:0] co_rdo_set,
    input wire [        `RFA_WAY_W-1:0] co_rdo_way,
    input wire                          ca_yld_valid,
    input wire                          co_yld_ready,
    input wire                          co_snp_valid,
    input wire [       `RFA_LINE_W-1:0] co_snp_line,
    input wire [       `RFA_LINE_W-1:0] tr_miss_line,
    input wire                          ca_vic_valid,
    input wire [       `RFA_LINE_W-1:0] ca_vic_line,
    input wire [       `RFA_LINE_W-1:0] ca_yld_line,
    input wire [            NUM_MB-1:0] wb_free,
    input wire [NUM_MB*`RFA_LINE_W-1:0] wb_line_flat,
    input wire                          match_valid,
    input wire                          snp_wb_hit,
    input wire [       `RFA_LINE_W-1:0] match_line,
    input wire                          credit_take,
    input wire [        MB_INDEX_W-1:0] msg_slot,
    input wire [                   2:0] msg_count,
    input wire                          beat_pop,
    input wire                          msg_pop,
    input wire [                   1:0] free_owed,
    input wire                          m_hreq_valid,
    input wire [         `RFA_MB_W+2:0] m_hreq_head,     // {credit, tag, type}
    input wire                          m_hreq_credit,
    input wire                          hreq_credit_ok,
    input wire                          resend_wait,
    input wire [       `RFA_LINE_W-1:0] m_hreq_line,
    input wire [NUM_MB*`RFA_LINE_W-1:0] mb_line_flat
);

  // The resend bound and the writeback starts need three m_hreq credits.
  generate
    if (HREQ_CREDITS < 3) begin : g_hreq_credits
      $error("rfa_coh needs HREQ_CREDITS of at least 3");
    end
  endgenerate

  // MISS BUFFER ALLOCATION
  a_alloc_after_ok :
  assert property (@(posedge clk) disable iff (!rst_n) ca_mb_alloc |-> $past(co_mb_ok));

  // The cache takes a miss only after it was shown unchanged for two cycles, so the line
  // compare of the cycle before is the compare of the acknowledged line.
  a_mb_line_compared :
  assert property (@(posedge clk) disable iff (!rst_n) ca_mb_alloc |-> (ca_mb_line == $past(
      tr_miss_line
  )) && (ca_mb_line == $past(
      tr_miss_line, 2
  )));

  // No acquire is sent for a line whose writeback is outstanding or starts with it.
  logic acquire_over_writeback;
  always_comb begin
    acquire_over_writeback = ca_yld_valid && co_yld_ready && (ca_yld_line == ca_mb_line);
    for (int i = 0; i < NUM_MB; i++) begin
      acquire_over_writeback = acquire_over_writeback
          || (!wb_free[i] && (wb_line_flat[`RFA_LINE_W*i+:`RFA_LINE_W] == ca_mb_line));
    end
  end

  a_acquire_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ca_mb_alloc |-> !acquire_over_writeback);

  // A victim picked in the cycle of a snoop match is never the snoop's line, because the
  // match holds the acknowledge back, so the writeback-slot compare of the result cycle
  // needs no allocation of that cycle.
  a_no_victim_of_snoop :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_valid && ca_mb_alloc && ca_vic_valid |-> (ca_vic_line != match_line));

  // SNOOP AND YIELD
  // A snoop matched in the cycle of a yield take of its line finds the way still VALID in
  // the tag stage, and is answered from the yield's writeback slot, which the compare of
  // the result cycle finds.
  a_snoop_sees_yield_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_snp_valid && ca_yld_valid && co_yld_ready && (ca_yld_line == co_snp_line)
      |=> snp_wb_hit);

  // GRANT CHANNEL
  a_hgnt_credit_kept :
  assert property (@(posedge clk) disable iff (!rst_n) s_hgnt_valid |-> !hgnt_full);

  a_fill_after_victim :
  assert property (@(posedge clk) disable iff (!rst_n) grant_fill |-> !grant_vic_pend);

  // One flit a cycle arrives and the message queue takes its head in every cycle, so a
  // message is taken in the cycle after it arrives.
  a_message_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) msg_count <= 3'd1);

  a_free_owed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_pop && msg_pop && (free_owed == 2'd3)));

  // An ACQUIRE_UNIQUE carries the line of the miss buffer it names, including one sent in
  // the cycle its buffer was taken.
  a_acquire_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_hreq_valid && (m_hreq_head[1:0] == 2'd0)
      |-> (m_hreq_line == mb_line_flat[`RFA_LINE_W*m_hreq_head[2+:MB_INDEX_W]+:`RFA_LINE_W]));

  // RESEND BOUND
  // Every credited ACQUIRE_UNIQUE leaves within R cycles of its CREDIT_GRANT on s_hgnt,
  // which is the cycle before the credit take. R assumes the home returns each m_hreq
  // credit in the cycle after its flit. A cycle in which the sender has no credit while a
  // home credit is late is excused, and so is every cycle of the resend backlog it builds,
  // by counting such cycles over the time the resend queue stays busy.
  localparam integer WAIT_W = 8;
  localparam integer LATE_W = 4;

  reg [LATE_W-1:0] hreq_owed_reg;  // flits sent whose credit is not yet back
  wire hreq_late = ((hreq_owed_reg - {{(LATE_W - 1) {1'b0}}, m_hreq_credit}) != '0);
  reg [WAIT_W-1:0] busy_excuse_reg;
  reg [NUM_MB-1:0] resend_pending_reg;
  reg [WAIT_W-1:0] resend_wait_reg[0:NUM_MB-1];
  wire send_credited = m_hreq_valid && m_hreq_head[`RFA_MB_W+2] && (m_hreq_head[1:0] == 2'd0);
  wire [MB_INDEX_W-1:0] send_tag = m_hreq_head[2+:MB_INDEX_W];
  integer n;

  always @(posedge clk) begin
    if (!rst_n) begin
      hreq_owed_reg      <= '0;
      busy_excuse_reg    <= '0;
      resend_pending_reg <= '0;
      for (n = 0; n < NUM_MB; n = n + 1) resend_wait_reg[n] <= '0;
    end else begin
      hreq_owed_reg <= hreq_owed_reg + {{(LATE_W - 1) {1'b0}}, m_hreq_valid}
                     - {{(LATE_W - 1) {1'b0}}, m_hreq_credit};
      if (!resend_wait) busy_excuse_reg <= '0;
      else if (hreq_late && !hreq_credit_ok && (busy_excuse_reg != '1))
        busy_excuse_reg <= busy_excuse_reg + 1'b1;
      for (n = 0; n < NUM_MB; n = n + 1) begin
        if (credit_take && (msg_slot == n[MB_INDEX_W-1:0])) begin
          resend_pending_reg[n] <= 1'b1;
          resend_wait_reg[n]    <= 8'd2;
        end else if (send_credited && (send_tag == n[MB_INDEX_W-1:0])) begin
          resend_pending_reg[n] <= 1'b0;
        end else if (resend_pending_reg[n] && (resend_wait_reg[n] != '1)) begin
          resend_wait_reg[n] <= resend_wait_reg[n] + 1'b1;
        end
      end
    end
  end

  localparam [WAIT_W:0] BOUND = RESEND_BOUND[WAIT_W:0];
  wire [WAIT_W:0] resend_allowed = BOUND + {1'b0, busy_excuse_reg};

  genvar g;
  generate
    for (g = 0; g < NUM_MB; g = g + 1) begin : g_resend
      a_resend_within_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          resend_pending_reg[g] |-> ({1'b0, resend_wait_reg[g]} <= resend_allowed));
    end
  endgenerate

  // FILL HANDSHAKE
  a_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (co_fill_valid && !ca_fill_ready) |=> co_fill_valid && $stable(
      co_fill_set
  ) && $stable(
      co_fill_way
  ) && $stable(
      co_fill_beat
  ));

  // READ-OUT HANDSHAKE
  a_rdo_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (co_rdo_valid && !ca_rdo_ready) |=> co_rdo_valid && $stable(
      co_rdo_dest
  ) && $stable(
      co_rdo_set
  ) && $stable(
      co_rdo_way
  ));

  // CORNERS
  c_yield_taken :
  cover property (@(posedge clk) disable iff (!rst_n) ca_yld_valid && co_yld_ready);

  c_fill_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) co_fill_valid && !ca_fill_ready);

  c_alloc_line :
  cover property (@(posedge clk) disable iff (!rst_n) ca_mb_alloc && (ca_mb_line != '0));

endmodule

bind rfa_coh rfa_coh_sva #(
    .NUM_MB      (NUM_MB),
    .MB_INDEX_W  (MB_INDEX_W),
    .HREQ_CREDITS(HREQ_CREDITS)
) u_rfa_coh_sva (
    .clk(clk),
    .rst_n(rst_n),
    .co_mb_ok(co_mb_ok),
    .ca_mb_alloc(ca_mb_alloc),
    .ca_mb_line(ca_mb_line),
    .s_hgnt_valid(s_hgnt_valid),
    .hgnt_full(u_grant.beat_full || u_grant.msg_full),
    .grant_fill(grant_fill),
    .grant_vic_pend(beat_vic_pend),
    .co_fill_valid(co_fill_valid),
    .ca_fill_ready(ca_fill_ready),
    .co_fill_set(co_fill_set),
    .co_fill_way(co_fill_way),
    .co_fill_beat(co_fill_beat),
    .co_rdo_valid(co_rdo_valid),
    .ca_rdo_ready(ca_rdo_ready),
    .co_rdo_dest(co_rdo_dest),
    .co_rdo_set(co_rdo_set),
    .co_rdo_way(co_rdo_way),
    .ca_yld_valid(ca_yld_valid),
    .co_yld_ready(co_yld_ready),
    .co_snp_valid(co_snp_valid),
    .co_snp_line(co_snp_line),
    .tr_miss_line(tr_miss_line),
    .ca_vic_valid(ca_vic_valid),
    .ca_vic_line(ca_vic_line),
    .ca_yld_line(ca_yld_line),
    .wb_free(wb_free),
    .wb_line_flat(u_wb.line_flat),
    .match_valid(u_snp.match_valid_reg),
    .snp_wb_hit(snp_wb_hit),
    .match_line(match_line),
    .credit_take(credit_take),
    .msg_slot(msg_slot),
    .msg_count(u_grant.msg_count),
    .beat_pop(u_grant.beat_pop),
    .msg_pop(u_grant.msg_pop),
    .free_owed(u_grant.free_owed_reg),
    .m_hreq_valid(m_hreq_valid),
    .m_hreq_head({
      m_hreq_flit[RFA_HREQ_CREDIT_LSB],
      m_hreq_flit[RFA_HREQ_TAG_LSB+:RFA_MB_W],
      m_hreq_flit[RFA_HREQ_TYPE_LSB+:2]
    }),
    .m_hreq_credit(m_hreq_credit),
    .hreq_credit_ok(u_wb.credit_ok),
    .resend_wait(u_mb.resend_wait),
    .m_hreq_line(m_hreq_flit[RFA_HREQ_LINE_LSB+:RFA_LINE_W]),
    .mb_line_flat(u_mb.mb_line_flat)
);
