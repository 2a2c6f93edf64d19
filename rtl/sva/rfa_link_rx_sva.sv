// Assertions for rfa_link_rx.
module rfa_link_rx_sva #(
    parameter integer CREDITS     = 4,
    parameter integer DROP_BAD    = 1,
    parameter integer DROP_CREDIT = 1,
    parameter integer CREDIT_SYNC = 0,
    parameter integer BALANCE_W   = 3,
    parameter integer PAR_W       = 2
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 s_valid,
    input wire                 s_credit,
    input wire                 rx_valid,
    input wire [    PAR_W-1:0] rx_slice_err,
    input wire                 rx_drop,
    input wire [BALANCE_W-1:0] balance_reg
);

  // RECEIVED FLITS
  a_valid_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(rx_valid && rx_drop));

  a_flit_on_wire :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_valid || rx_drop) |-> s_valid);

  a_drop_for_parity :
  assert property (@(posedge clk) disable iff (!rst_n) rx_drop |-> rx_slice_err != '0);

  a_good_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_valid && (DROP_BAD != 0)) |-> rx_slice_err == '0);

  // CREDIT RETURN
  // A SYNC already returns the credit of a dropped flit, and a second return would let the
  // sender overfill the buffer.
  a_one_return_path :
  assert property (@(posedge clk) (CREDIT_SYNC == 0) || (DROP_CREDIT == 0));

  // Without SYNC flits no more credits can be owed than the sender holds.
  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (CREDIT_SYNC != 0) || (int'(balance_reg) <= CREDITS));

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |=> !s_credit);

endmodule

bind rfa_link_rx rfa_link_rx_sva #(
    .CREDITS    (CREDITS),
    .DROP_BAD   (DROP_BAD),
    .DROP_CREDIT(DROP_CREDIT),
    .CREDIT_SYNC(CREDIT_SYNC),
    .BALANCE_W  (BALANCE_W),
    .PAR_W      (PAR_W)
) u_rfa_link_rx_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_valid     (s_valid),
    .s_credit    (s_credit),
    .rx_valid    (rx_valid),
    .rx_slice_err(rx_slice_err),
    .rx_drop     (rx_drop),
    .balance_reg (balance_reg)
);
