// Formal wrapper for rfa_fifo: no overflow, no underflow, and words leave in push order.
module rfa_fifo_formal #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             push,
    input wire [WIDTH-1:0] push_data,
    input wire             pop,
    input wire             pick        // marks the pushed word to follow
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);

  wire [WIDTH-1:0] head;
  wire full;
  wire empty;
  wire [COUNT_W-1:0] count;

  rfa_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head     (head),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  // RESET AT START
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // ENVIRONMENT
  always @(*) begin
    if (rst_n) begin
      assume (!push || !full);
      assume (!pop || !empty);
    end
  end

  // FOLLOWED WORD
  reg               tracked_reg;
  reg [  WIDTH-1:0] tracked_data_reg;
  reg [COUNT_W-1:0] ahead_reg;  // words in front of it

  always @(posedge clk) begin
    if (!rst_n) begin
      tracked_reg <= 1'b0;
      ahead_reg   <= {COUNT_W{1'b0}};
    end else if (tracked_reg) begin
      if (pop) begin
        if (ahead_reg == {COUNT_W{1'b0}}) tracked_reg <= 1'b0;
        else ahead_reg <= ahead_reg - 1'b1;
      end
    end else if (push && pick) begin
      tracked_reg      <= 1'b1;
      tracked_data_reg <= push_data;
      ahead_reg        <= count - (pop ? 1'b1 : 1'b0);
    end
  end

  // PROPERTIES
  localparam integer SUM_W = COUNT_W + 1;
  wire [SUM_W-1:0] rd_wide = {{(SUM_W - PTR_W) {1'b0}}, u_dut.rd_ptr_reg};
  wire [SUM_W-1:0] rd_plus_count = rd_wide + {1'b0, count};
  wire [SUM_W-1:0] rd_plus_ahead = rd_wide + {1'b0, ahead_reg};
  wire [SUM_W-1:0] wrap = DEPTH;
  wire [SUM_W-1:0] expect_wr = (rd_plus_count >= wrap) ? rd_plus_count - wrap : rd_plus_count;
  wire [SUM_W-1:0] tracked_slot = (rd_plus_ahead >= wrap) ? rd_plus_ahead - wrap : rd_plus_ahead;

  always @(*) begin
    if (started && rst_n) begin
      a_count_range : assert (count <= DEPTH);
      a_full_flag : assert (full == (count == DEPTH));
      a_empty_flag : assert (empty == (count == 0));
      a_order : assert (!(tracked_reg && pop && (ahead_reg == 0)) || (head == tracked_data_reg));
      a_tracked_inside : assert (!tracked_reg || (ahead_reg < count));

      // induction lemmas
      a_rd_range : assert (u_dut.rd_ptr_reg < DEPTH);
      a_wr_range : assert (u_dut.wr_ptr_reg < DEPTH);
      a_pointers : assert (expect_wr[PTR_W-1:0] == u_dut.wr_ptr_reg);
      a_tracked_stored :
      assert (!tracked_reg || (u_dut.entry[tracked_slot[PTR_W-1:0]] == tracked_data_reg));
    end
  end

endmodule
