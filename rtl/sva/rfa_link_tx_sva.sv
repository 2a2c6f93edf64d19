// Assertions for rfa_link_tx.
`include "rfa_widths.vh"
module rfa_link_tx_sva #(
    parameter integer FLIT_W     = `RFA_RSP_W,
    parameter integer PAR_W      = `RFA_RSP_PAR_W,
    parameter integer CREDITS    = 8,
    parameter integer CREDIT_W   = 4,
    parameter integer IDLE_W     = 16,
    parameter integer COUNT_W    = `RFA_CNT_W,
    parameter integer SYNC_FLITS = 1,
    parameter integer SLICE_W    = 32
) (
    input wire                clk,
    input wire                rst_n,
    input wire                has_credit,
    input wire                send,
    input wire [  IDLE_W-1:0] cfg_sync_idle,
    input wire [ COUNT_W-1:0] sync_count,
    input wire                sync_send,
    input wire [CREDIT_W-1:0] credit_count,
    input wire                m_valid,
    input wire [  FLIT_W-1:0] m_flit,
    input wire [   PAR_W-1:0] m_par,
    input wire                m_credit
);

  // EXPECTED PARITY
  logic [PAR_W-1:0] par_expected;

  always_comb begin
    par_expected = '0;
    for (int b = 0; b < FLIT_W; b++) begin
      par_expected[b/SLICE_W] ^= m_flit[b];
    end
  end

  // SEND HANDSHAKE
  a_send_credit :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) send |-> has_credit);

  a_one_flit :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(send && sync_send));

  a_valid_follows :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ##1 m_valid == $past(
      send || sync_send
  ));

  // Without SYNC flits the running count stays at zero.
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ##1 sync_count == $past(
      sync_count
  ) + COUNT_W'($past(
      send && (SYNC_FLITS != 0)
  )));

  // SYNC FLITS
  // A SYNC needs a missing credit and an idle wire, so it never follows a flit directly.
  a_sync_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    sync_send |-> (cfg_sync_idle != '0) && (SYNC_FLITS != 0));

  a_sync_missing_credit :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    sync_send |-> int'(credit_count) < CREDITS);

  a_sync_idle_wire :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) sync_send |-> !m_valid);

  // LINK
  a_parity :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    m_valid |-> m_par == par_expected);

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |=> !m_valid);

  // CORNERS
  c_sync :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) sync_send);

  c_send_with_return :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) send && m_credit);

endmodule

bind rfa_link_tx rfa_link_tx_sva #(
    .FLIT_W    (FLIT_W),
    .PAR_W     (PAR_W),
    .CREDITS   (CREDITS),
    .CREDIT_W  (CREDIT_W),
    .IDLE_W    (IDLE_W),
    .COUNT_W   (COUNT_W),
    .SYNC_FLITS(SYNC_FLITS),
    .SLICE_W   (SLICE_W)
) u_rfa_link_tx_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .has_credit   (has_credit),
    .send         (send),
    .cfg_sync_idle(cfg_sync_idle),
    .sync_count   (sync_count),
    .sync_send    (sync_send),
    .credit_count (credit_count),
    .m_valid      (m_valid),
    .m_flit       (m_flit),
    .m_par        (m_par),
    .m_credit     (m_credit)
);
