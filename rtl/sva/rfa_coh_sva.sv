// Assertions for rfa_coh.
`include "rfa_widths.vh"
module rfa_coh_sva #(
    parameter integer NUM_MB = 16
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
    input wire [       `RFA_LINE_W-1:0] match_line
);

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
    .NUM_MB(NUM_MB)
) u_rfa_coh_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .co_mb_ok      (co_mb_ok),
    .ca_mb_alloc   (ca_mb_alloc),
    .ca_mb_line    (ca_mb_line),
    .s_hgnt_valid  (s_hgnt_valid),
    .hgnt_full     (u_grant.hgnt_full),
    .grant_fill    (grant_fill),
    .grant_vic_pend(head_vic_pend),
    .co_fill_valid (co_fill_valid),
    .ca_fill_ready (ca_fill_ready),
    .co_fill_set   (co_fill_set),
    .co_fill_way   (co_fill_way),
    .co_fill_beat  (co_fill_beat),
    .co_rdo_valid  (co_rdo_valid),
    .ca_rdo_ready  (ca_rdo_ready),
    .co_rdo_dest   (co_rdo_dest),
    .co_rdo_set    (co_rdo_set),
    .co_rdo_way    (co_rdo_way),
    .ca_yld_valid  (ca_yld_valid),
    .co_yld_ready  (co_yld_ready),
    .co_snp_valid  (co_snp_valid),
    .co_snp_line   (co_snp_line),
    .tr_miss_line  (tr_miss_line),
    .ca_vic_valid  (ca_vic_valid),
    .ca_vic_line   (ca_vic_line),
    .ca_yld_line   (ca_yld_line),
    .wb_free       (wb_free),
    .wb_line_flat  (u_wb.line_flat),
    .match_valid   (u_snp.match_valid_reg),
    .snp_wb_hit    (snp_wb_hit),
    .match_line    (match_line)
);
