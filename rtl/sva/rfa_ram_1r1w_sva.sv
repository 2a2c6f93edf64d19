// Assertions for rfa_ram_1r1w.
module rfa_ram_1r1w_sva #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 266,
    parameter integer ADDR_W = 6
) (
    input wire              clk,
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire              rd_en,
    input wire [ADDR_W-1:0] rd_addr,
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
  a_wr_addr_range :
  assert property (@(posedge clk) disable iff ($time == 0) wr_en |-> (int'(wr_addr) < DEPTH));

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff ($time == 0) rd_en |-> (int'(rd_addr) < DEPTH));

  a_inj_addr_range :
  assert property (@(posedge clk) disable iff ($time == 0) inj_req |-> (int'(inj_addr) < DEPTH));

  // ACCESS MIX
  c_same_address :
  cover property (@(posedge clk) disable iff ($time == 0) wr_en && rd_en && (wr_addr == rd_addr));

endmodule

bind rfa_ram_1r1w rfa_ram_1r1w_sva #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_rfa_ram_1r1w_sva (
    .clk     (clk),
    .wr_en   (wr_en),
    .wr_addr (wr_addr),
    .rd_en   (rd_en),
    .rd_addr (rd_addr),
    .inj_req (inj_req),
    .inj_addr(inj_addr)
);
