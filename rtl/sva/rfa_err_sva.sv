// Assertions for rfa_err.
`include "rfa_widths.vh"
module rfa_err_sva #(
    parameter integer NUM_IRQ = 6,
    parameter integer NUM_COUNT = 6,
    parameter integer COUNT_W = 32,
    parameter integer QUARANTINE_COUNT_W = 9,
    parameter integer LOG_FLAGS_W = 2
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [                  COUNT_W-1:0] er_corr_count,
    input wire [                  COUNT_W-1:0] er_uncorr_count,
    input wire [                  COUNT_W-1:0] er_req_par_drops,
    input wire [                  COUNT_W-1:0] er_prot_err_count,
    input wire [                  COUNT_W-1:0] er_retry_count,
    input wire [                  COUNT_W-1:0] er_completion_count,
    input wire [                NUM_COUNT-1:0] rg_count_clear,
    input wire [                  NUM_IRQ-1:0] irq_status_next,
    input wire [                  NUM_IRQ-1:0] cfg_irq_enable,
    input wire                                 irq,
    input wire [`RFA_NUM_SET*`RFA_NUM_WAY-1:0] er_quarantine,
    input wire [       QUARANTINE_COUNT_W-1:0] er_quarantine_count,
    input wire                                 ca_qrt_valid,
    input wire                                 qrt_take,
    input wire [              LOG_FLAGS_W-1:0] log_flags,            // ERR_LOG UNCORR and VALID
    input wire                                 rg_err_log_clear,
    input wire                                 any_ue
);

  `include "rfa_defs.vh"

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
    rg_count_clear[0] |=> er_corr_count == '0);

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
    for (s = 0; s < RFA_NUM_SET; s = s + 1) begin : g_set
      a_set_keeps_way :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(&er_quarantine[RFA_NUM_WAY*s+:RFA_NUM_WAY]));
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
    log_flags == '1 && !rg_err_log_clear |=> log_flags == '1);

  a_uncorr_logged :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) any_ue |=> log_flags == '1);

  // QUARANTINE REQUESTS
  // The cache asks only for a way that is not quarantined while two ways of its set are
  // left, counting its request of the cycle before, so a refusal here is never expected.
  a_quarantine_taken :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ca_qrt_valid |-> qrt_take);

endmodule

bind rfa_err rfa_err_sva #(
    .NUM_IRQ           (NUM_IRQ),
    .NUM_COUNT         (NUM_COUNT),
    .COUNT_W           (COUNT_W),
    .QUARANTINE_COUNT_W(QUARANTINE_COUNT_W),
    .LOG_FLAGS_W       (LOG_FLAGS_W)
) u_rfa_err_sva (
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
    .log_flags          (er_err_log[LOG_FLAGS_W-1:0]),
    .rg_err_log_clear   (rg_err_log_clear),
    .any_ue             (any_ue)
);
