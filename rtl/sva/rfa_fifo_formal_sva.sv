// Simulation twin of the rfa_fifo proof: no overflow, no underflow, words leave in order.
module rfa_fifo_formal_sva #(
    parameter integer DEPTH   = 4,
    parameter integer WIDTH   = 32,
    parameter integer PTR_W   = 2,
    parameter integer COUNT_W = 3
) (
    input wire               clk,
    input wire               rst_n,
    input wire               push,
    input wire [  WIDTH-1:0] push_data,
    input wire               pop,
    input wire [  WIDTH-1:0] head,
    input wire               full,
    input wire               empty,
    input wire [COUNT_W-1:0] count,
    input wire [  PTR_W-1:0] rd_ptr_reg,
    input wire [  PTR_W-1:0] wr_ptr_reg
);

  // FOLLOWED WORD
  // The proof follows any pushed word. Here the next word pushed while none is followed is
  // taken, so every run follows a long series of words.
  reg               tracked_reg;
  reg [  WIDTH-1:0] tracked_data_reg;
  reg [COUNT_W-1:0] ahead_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracked_reg <= 1'b0;
      ahead_reg   <= '0;
    end else if (tracked_reg) begin
      if (pop) begin
        if (ahead_reg == '0) tracked_reg <= 1'b0;
        else ahead_reg <= ahead_reg - 1'b1;
      end
    end else if (push) begin
      tracked_reg      <= 1'b1;
      tracked_data_reg <= push_data;
      ahead_reg        <= count - COUNT_W'(pop);
    end
  end

  // POINTER SUM
  localparam integer SUM_W = COUNT_W + 1;
  wire [SUM_W-1:0] rd_plus_count = SUM_W'(rd_ptr_reg) + SUM_W'(count);
  wire [SUM_W-1:0] wrap = SUM_W'(DEPTH);
  wire [SUM_W-1:0] expect_wr = (rd_plus_count >= wrap) ? rd_plus_count - wrap : rd_plus_count;

  // PROPERTIES
  // The simulator can see the random initial clock as a rising edge at time zero, before
  // the testbench has driven its inputs, so that edge is not checked.
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) int'(count) <= DEPTH);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) full == (int'(count) == DEPTH));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) empty == (count == '0));

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      tracked_reg && pop && (ahead_reg == '0) |-> head == tracked_data_reg);

  a_tracked_inside :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) tracked_reg |-> ahead_reg < count);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      int'(rd_ptr_reg) < DEPTH && int'(wr_ptr_reg) < DEPTH && expect_wr == SUM_W'(wr_ptr_reg));

endmodule

bind rfa_fifo rfa_fifo_formal_sva #(
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH),
    .PTR_W  (PTR_W),
    .COUNT_W(COUNT_W)
) u_rfa_fifo_formal_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .push_data (push_data),
    .pop       (pop),
    .head      (head),
    .full      (full),
    .empty     (empty),
    .count     (count),
    .rd_ptr_reg(rd_ptr_reg),
    .wr_ptr_reg(wr_ptr_reg)
);
