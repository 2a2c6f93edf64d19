// Formal wrapper for rfa_credit_cnt: credits are conserved and never over or under flow.
module rfa_credit_cnt_formal #(
    parameter integer INIT = 4,
    parameter integer MAX  = 4
) (
    input wire clk,
    input wire rst_n,
    input wire credit,
    input wire send
);

  localparam integer COUNT_W = $clog2(MAX + 1);

  wire               has_credit;
  wire [COUNT_W-1:0] count;

  rfa_credit_cnt #(
      .INIT(INIT),
      .MAX (MAX)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .credit    (credit),
      .send      (send),
      .has_credit(has_credit),
      .count     (count)
  );

  // RESET AT START
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // RECEIVER MODEL
  // Buffers of the receiver that the sender holds no credit for, either in use or not yet
  // granted (MAX - INIT at reset). A credit comes back only for one of them.
  reg [COUNT_W-1:0] used_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= MAX - INIT;
    end else begin
      used_reg <= used_reg + (send ? 1'b1 : 1'b0) - (credit ? 1'b1 : 1'b0);
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!send || has_credit);
      assume (!credit || (used_reg != 0));
    end
  end

  // PROPERTIES
  always @(*) begin
    if (started && rst_n) begin
      a_count_range : assert (count <= MAX);
      a_conserved : assert (count + used_reg == MAX);
      a_has_credit_flag : assert (has_credit == (count != 0));
      a_no_overflow : assert (!(credit && !send) || (count < MAX));
      a_no_underflow : assert (!(send && !credit) || (count != 0));
    end
  end

endmodule
