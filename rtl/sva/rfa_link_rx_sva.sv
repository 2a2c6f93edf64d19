// Assertions for rfa_link_rx.
module rfa_link_rx_sva #(
    parameter integer CREDITS      = 4,
    parameter integer DROP_BAD     = 1,
    parameter integer DROP_CREDIT  = 1,
    parameter integer CREDIT_SYNC  = 0,
    parameter integer KEEP_BALANCE = 1,
    parameter integer PAR_W        = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire             s_credit,
    input wire             rx_valid,
    input wire [PAR_W-1:0] rx_slice_err,
    input wire             rx_drop,
    input wire             sync_good,
    input wire             sync_hold
);

  // SENDER MODEL
  // Credits the sender holds, as far as the port shows, without this cycle's return. A flit
  // lost on the way only makes the model richer than the sender. The sender holds no credit
  // when it sends a SYNC, so a good SYNC restarts the model from zero.
  int  sender_base;
  wire sender_spend = rx_valid || ((CREDIT_SYNC == 0) && rx_drop);

  always @(posedge clk) begin
    if (!rst_n) begin
      sender_base <= CREDITS;
    end else if (sync_good) begin
      sender_base <= 0;
    end else begin
      sender_base <= sender_base + int'(s_credit) - int'(sender_spend);
    end
  end

  a_sender_within_initial :
  assert property (@(posedge clk) disable iff (!rst_n) sender_base + int'(s_credit) <= CREDITS);

  // RECEIVED FLITS
  a_valid_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(rx_valid && rx_drop));

  a_flit_on_wire :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_valid || rx_drop || sync_good) |-> s_valid);

  a_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_drop |-> (rx_slice_err != '0) || (CREDIT_SYNC != 0));

  a_good_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_valid && (DROP_BAD != 0)) |-> rx_slice_err == '0);

  a_sync_not_credited :
  assert property (@(posedge clk) disable iff (!rst_n) sync_good |-> !rx_valid && !rx_drop);

  // CREDIT RETURN
  // A SYNC already returns the credit of a dropped flit, and a second return would let the
  // sender overfill the buffer.
  a_one_return_path :
  assert property (@(posedge clk) (CREDIT_SYNC == 0) || (DROP_CREDIT == 0));

  // Without a balance only the freed buffer may return a credit.
  a_direct_one_source :
  assert property (@(posedge clk)
      (KEEP_BALANCE != 0) || ((CREDIT_SYNC == 0) && (DROP_CREDIT == 0)));

  // The step of a SYNC reaches the balance one cycle late, so the credit decision waits too.
  a_credit_held_after_sync :
  assert property (@(posedge clk) disable iff (!rst_n) sync_hold |=> !s_credit);

  a_hold_on_sync :
  assert property (@(posedge clk) disable iff (!rst_n) sync_hold |-> sync_good);

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |=> !s_credit);

  // CORNERS
  // A good flit dropped because every credit was owed, seen only on s_req.
  c_overfill :
  cover property (@(posedge clk) disable iff (!rst_n) rx_drop && (rx_slice_err == '0));

endmodule

bind rfa_link_rx rfa_link_rx_sva #(
    .CREDITS     (CREDITS),
    .DROP_BAD    (DROP_BAD),
    .DROP_CREDIT (DROP_CREDIT),
    .CREDIT_SYNC (CREDIT_SYNC),
    .KEEP_BALANCE(KEEP_BALANCE),
    .PAR_W       (PAR_W)
) u_rfa_link_rx_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_valid     (s_valid),
    .s_credit    (s_credit),
    .rx_valid    (rx_valid),
    .rx_slice_err(rx_slice_err),
    .rx_drop     (rx_drop),
    .sync_good   (sync_good),
    .sync_hold   (sync_hold)
);
