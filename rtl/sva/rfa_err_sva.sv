// Assertions for rfa_err.
module rfa_err_sva (
    input wire         clk,
    input wire         rst_n,
    input wire [ 31:0] er_corr_count,
    input wire [ 31:0] er_uncorr_count,
    input wire [ 31:0] er_req_par_drops,
    input wire [ 31:0] er_prot_err_count,
    input wire [ 31:0] er_retry_count,
    input wire [ 31:0] er_completion_count,
    input wire [  5:0] rg_count_clear,
    input wire [  5:0] irq_status_next,
    input wire [  5:0] cfg_irq_enable,
    input wire         irq,
    input wire [255:0] er_quarantine,
    input wire [  8:0] er_quarantine_count,
    input wire         ca_qrt_valid,
    input wire         qrt_take,
    input wire [  1:0] log_flags,            // ERR_LOG UNCORR and VALID
    input wire         rg_err_log_clear,
    input wire         any_ue
);

  // STARTUP
  // The simulator can see the random initial clock as a rising edge at time zero, before
  // the testbench has driven its inputs, so that edge is not checked.

  // COUNTERS
  // Between clears a counter never goes down, so it saturates instead of wrapping.
  a_corr_up :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    !rg_count_clear[0] |=> er_corr_count >= $past(
      er_corr_count
  ));

  a_uncorr_up :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    !rg_count_clear[1] |=> er_uncorr_count >= $past(
      er_uncorr_count
  ));

  a_par_up :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    !rg_count_clear[2] |=> er_req_par_drops >= $past(
      er_req_par_drops
  ));

  a_prot_up :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    !rg_count_clear[3] |=> er_prot_err_count >= $past(
      er_prot_err_count
  ));

  a_retry_up :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    !rg_count_clear[4] |=> er_retry_count >= $past(
      er_retry_count
  ));

  a_completion_up :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    !rg_count_clear[5] |=> er_completion_count >= $past(
      er_completion_count
  ));

  a_clear_zero :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    rg_count_clear[0] |=> er_corr_count == 32'd0);

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ##1 irq == $past(
      |(irq_status_next & cfg_irq_enable)
  ));

  a_irq_reset :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |=> !irq);

  // QUARANTINE
  genvar s;
  generate
    for (s = 0; s < 64; s = s + 1) begin : g_set
      a_set_keeps_way :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(&er_quarantine[4*s+:4]));
    end
  endgenerate

  a_quarantine_count :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $countones(
      er_quarantine
  ) == int'(er_quarantine_count));

  a_quarantine_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ##1 ((er_quarantine & $past(
      er_quarantine
  )) == $past(
      er_quarantine
  )));

  // ERROR LOG
  a_uncorr_kept :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    log_flags == 2'b11 && !rg_err_log_clear |=> log_flags == 2'b11);

  a_uncorr_logged :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) any_ue |=> log_flags == 2'b11);

  // CORNERS
  c_quarantine_refused :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) ca_qrt_valid && !qrt_take);

endmodule

bind rfa_err rfa_err_sva u_rfa_err_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .er_corr_count      (er_corr_count),
    .er_uncorr_count    (er_uncorr_count),
    .er_req_par_drops   (er_req_par_drops),
    .er_prot_err_count  (er_prot_err_count),
    .er_retry_count     (er_retry_count),
    .er_completion_count(er_completion_count),
    .rg_count_clear     (rg_count_clear),
    .irq_status_next    (irq_status_next),
    .cfg_irq_enable     (cfg_irq_enable),
    .irq                (irq),
    .er_quarantine      (er_quarantine),
    .er_quarantine_count(er_quarantine_count),
    .ca_qrt_valid       (ca_qrt_valid),
    .qrt_take           (qrt_take),
    .log_flags          (er_err_log[1:0]),
    .rg_err_log_clear   (rg_err_log_clear),
    .any_ue             (any_ue)
);
