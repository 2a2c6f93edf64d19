// Assertions for rfa_regs.
`include "rfa_widths.vh"
module rfa_regs_sva #(
    parameter integer NUM_COUNT = 6
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       s_apb_psel,
    input wire                       s_apb_penable,
    input wire                       s_apb_pwrite,
    input wire [`RFA_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`RFA_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`RFA_APB_DATA_W-1:0] s_apb_prdata,
    input wire                       s_apb_pready,
    input wire                       s_apb_pslverr,
    input wire [      NUM_COUNT-1:0] rg_count_clear,
    input wire                       cfg_bar_stage_valid,
    input wire                       write_reg
);

  `include "rfa_defs.vh"

  // STARTUP
  // The simulator can see the random initial clock as a rising edge at time zero, before
  // the testbench has driven its inputs, so that edge is not checked.
  wire access = s_apb_psel && s_apb_penable;

  // REQUESTER PROTOCOL
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) s_apb_penable |-> s_apb_psel);

  a_setup_before_access :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    access && !s_apb_pready |=> access && $stable(
      {s_apb_pwrite, s_apb_paddr, s_apb_pwdata}
  ));

  // ONE WAIT STATE
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) s_apb_pready |-> access);

  a_ready_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    access && !s_apb_pready |=> s_apb_pready);

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) s_apb_pready |=> !s_apb_pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) s_apb_pslverr |-> s_apb_pready);

  a_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    !(s_apb_pready && !s_apb_pwrite) |-> (s_apb_prdata == '0));

  a_reset_not_ready :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |=> !s_apb_pready);

  // STROBES
  a_one_counter_clear :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $onehot0(rg_count_clear));

  a_strobe_in_completion :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    write_reg |-> s_apb_pready && s_apb_pwrite && !s_apb_pslverr);

  a_stage_needs_write :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cfg_bar_stage_valid |-> write_reg);

  // CORNERS
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) s_apb_pslverr);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) s_apb_pready ##1 s_apb_psel);

endmodule

bind rfa_regs rfa_regs_sva #(
    .NUM_COUNT(NUM_COUNT)
) u_rfa_regs_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_apb_psel         (s_apb_psel),
    .s_apb_penable      (s_apb_penable),
    .s_apb_pwrite       (s_apb_pwrite),
    .s_apb_paddr        (s_apb_paddr),
    .s_apb_pwdata       (s_apb_pwdata),
    .s_apb_prdata       (s_apb_prdata),
    .s_apb_pready       (s_apb_pready),
    .s_apb_pslverr      (s_apb_pslverr),
    .rg_count_clear     (rg_count_clear),
    .cfg_bar_stage_valid(cfg_bar_stage_valid),
    .write_reg          (write_reg)
);
