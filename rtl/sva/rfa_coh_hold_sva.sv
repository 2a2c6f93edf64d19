// Hold requests of rfa_coh against the holds that the tag stage arms.
`include "rfa_widths.vh"
module rfa_coh_hold_sva #(
    parameter integer REQUEST_BOUND = 8
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [             1:0] ca_hold_valid,  // [0] snoop match, [1] yield taken
    input wire [2*`RFA_SET_W-1:0] ca_hold_set,
    input wire [2*`RFA_WAY_W-1:0] ca_hold_way,
    input wire                    co_hold_valid,
    input wire [  `RFA_SET_W-1:0] co_hold_set,
    input wire [  `RFA_WAY_W-1:0] co_hold_way
);

  localparam integer SET_W = `RFA_SET_W;
  localparam integer WAY_W = `RFA_WAY_W;
  localparam integer INDEX_W = SET_W + WAY_W;
  localparam integer NUM_INDEX = 1 << INDEX_W;
  localparam integer AGE_W = $clog2(REQUEST_BOUND + 2);

  // ARMED HOLDS WAITING FOR THEIR REQUEST
  // The tracker keeps one hold per chain, so two arms of one way before its request are
  // served by that one request.
  wire [INDEX_W-1:0] snoop_index = {ca_hold_set[0+:SET_W], ca_hold_way[0+:WAY_W]};
  wire [INDEX_W-1:0] yield_index = {ca_hold_set[SET_W+:SET_W], ca_hold_way[WAY_W+:WAY_W]};
  wire [INDEX_W-1:0] request_index = {co_hold_set, co_hold_way};

  reg [NUM_INDEX-1:0] pending_reg;
  reg [AGE_W-1:0] age_reg[0:NUM_INDEX-1];
  reg [AGE_W-1:0] oldest;
  integer n;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= '0;
      for (n = 0; n < NUM_INDEX; n = n + 1) age_reg[n] <= '0;
    end else begin
      for (n = 0; n < NUM_INDEX; n = n + 1) begin
        if (co_hold_valid && (request_index == n[INDEX_W-1:0])) begin
          pending_reg[n] <= 1'b0;
          age_reg[n]     <= '0;
        end else if ((ca_hold_valid[0] && (snoop_index == n[INDEX_W-1:0]))
                     || (ca_hold_valid[1] && (yield_index == n[INDEX_W-1:0]))) begin
          pending_reg[n] <= 1'b1;
          if (!pending_reg[n]) age_reg[n] <= '0;
          else if (age_reg[n] != '1) age_reg[n] <= age_reg[n] + 1'b1;
        end else if (pending_reg[n] && (age_reg[n] != '1)) begin
          age_reg[n] <= age_reg[n] + 1'b1;
        end
      end
    end
  end

  always @(*) begin
    oldest = '0;
    for (n = 0; n < NUM_INDEX; n = n + 1) begin
      if (pending_reg[n] && (age_reg[n] > oldest)) oldest = age_reg[n];
    end
  end

  // PROPERTIES
  a_hold_requested :
  assert property (@(posedge clk) disable iff (!rst_n) int'(oldest) < REQUEST_BOUND);

  // CORNERS
  c_both_armed :
  cover property (@(posedge clk) disable iff (!rst_n) ca_hold_valid == 2'b11);

  c_request_waits :
  cover property (@(posedge clk) disable iff (!rst_n) int'(oldest) >= 2);

endmodule

bind rfa_top rfa_coh_hold_sva u_rfa_coh_hold_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ca_hold_valid(ca_hold_valid),
    .ca_hold_set  (ca_hold_set),
    .ca_hold_way  (ca_hold_way),
    .co_hold_valid(co_hold_valid),
    .co_hold_set  (co_hold_set),
    .co_hold_way  (co_hold_way)
);
