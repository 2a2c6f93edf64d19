// Assertions for rfa_ram_sp.
module rfa_ram_sp_sva #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 73,
    parameter integer ADDR_W = 8
) (
    input wire              clk,
    input wire              en,
    input wire              we,
    input wire [ADDR_W-1:0] addr,
    input wire              inj_req,
    input wire [ADDR_W-1:0] inj_addr
);

  // PARAMETERS
  initial begin
    assert (ADDR_W == ((DEPTH > 1) ? $clog2(DEPTH) : 1))
    else $error("ADDR_W overridden");
    assert (WIDTH > 0)
    else $error("WIDTH must be positive");
  end

  // STARTUP
  // The simulator can see the random initial clock as a rising edge at time zero, before
  // the testbench has driven its inputs, so that edge is not checked.

  // ADDRESS RANGE
  a_addr_range :
  assert property (@(posedge clk) disable iff ($time == 0) en |-> (int'(addr) < DEPTH));

  a_inj_addr_range :
  assert property (@(posedge clk) disable iff ($time == 0) inj_req |-> (int'(inj_addr) < DEPTH));

  // ACCESS MIX
  c_write :
  cover property (@(posedge clk) disable iff ($time == 0) en && we);

  c_read_after_write :
  cover property (@(posedge clk) disable iff ($time == 0) en && we ##1 en && !we);

endmodule

bind rfa_ram_sp rfa_ram_sp_sva #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_rfa_ram_sp_sva (
    .clk     (clk),
    .en      (en),
    .we      (we),
    .addr    (addr),
    .inj_req (inj_req),
    .inj_addr(inj_addr)
);
