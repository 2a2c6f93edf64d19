// Credited flit receiver with parity check and credit return for one fabric channel.
`include "rfa_widths.vh"
module rfa_link_rx #(
    parameter integer FLIT_W = `RFA_SNP_W,
    parameter integer CREDITS = `RFA_SNP_CREDITS,
    parameter integer DROP_BAD = 1,  // drop a flit with a parity error
    parameter integer DROP_CREDIT = 1,  // return a dropped flit's credit at once, never with SYNC
    parameter integer CREDIT_SYNC = 0,  // the sender also sends SYNC flits
    parameter integer SYNC_TYPE_LSB = 0,
    parameter integer SYNC_TYPE_W = 1,
    parameter [SYNC_TYPE_W-1:0] SYNC_TYPE = {SYNC_TYPE_W{1'b0}},
    parameter integer SYNC_COUNT_LSB = 0,
    parameter integer COUNT_W = `RFA_CNT_W,
    parameter integer BALANCE_W = (CREDIT_SYNC != 0) ? COUNT_W + 2 : $clog2(CREDITS + 2),
    parameter integer SLICE_W = 32,  // link layer parity slice
    parameter integer PAR_W = (FLIT_W + SLICE_W - 1) / SLICE_W  // derived, leave at default
) (
    input wire clk,
    input wire rst_n,

    // LINK
    input  wire              s_valid,
    input  wire [FLIT_W-1:0] s_flit,
    input  wire [ PAR_W-1:0] s_par,
    output wire              s_credit,

    // RECEIVED FLITS
    output wire             rx_valid,      // credited flit for the buffer
    output wire [PAR_W-1:0] rx_slice_err,
    output wire             rx_drop,       // flit dropped for parity

    // BUFFER
    input wire rx_free  // one buffer freed
);

  `include "rfa_defs.vh"

  localparam [BALANCE_W-1:0] BALANCE_ZERO = {BALANCE_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};

  // PARITY
  wire par_err;

  rfa_parity_chk #(
      .W      (FLIT_W),
      .SLICE_W(SLICE_W)
  ) u_par (
      .data     (s_flit),
      .par      (s_par),
      .slice_err(rx_slice_err),
      .error    (par_err)
  );

  // A dropped flit is not counted, because its type field cannot be trusted. On a SYNC
  // channel the next SYNC returns its credit.
  wire is_sync = (CREDIT_SYNC != 0) && (s_flit[SYNC_TYPE_LSB+:SYNC_TYPE_W] == SYNC_TYPE);

  assign rx_drop  = (DROP_BAD != 0) && s_valid && par_err;
  assign rx_valid = s_valid && !rx_drop && !is_sync;

  // SYNC COUNT
  wire [BALANCE_W-1:0] sync_delta;

  generate
    if (CREDIT_SYNC != 0) begin : g_sync
      reg sync_valid_reg;
      reg [COUNT_W-1:0] sync_count_reg;
      reg [COUNT_W-1:0] rcv_count_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          sync_valid_reg <= 1'b0;
          sync_count_reg <= {COUNT_W{1'b0}};
          rcv_count_reg  <= {COUNT_W{1'b0}};
        end else begin
          sync_valid_reg <= s_valid && is_sync && !par_err;
          sync_count_reg <= s_flit[SYNC_COUNT_LSB+:COUNT_W];
          if (sync_valid_reg) begin
            rcv_count_reg <= sync_count_reg + (rx_valid ? COUNT_ONE : COUNT_ZERO);
          end else begin
            rcv_count_reg <= rcv_count_reg + (rx_valid ? COUNT_ONE : COUNT_ZERO);
          end
        end
      end

      // The SYNC difference is taken as signed so that a count that is somehow ahead
      // withholds credits instead of returning 255 of them.
      wire [COUNT_W-1:0] sync_diff = sync_count_reg - rcv_count_reg;
      wire sync_negative = sync_diff[COUNT_W-1];

      assign sync_delta = sync_valid_reg
                        ? {{(BALANCE_W - COUNT_W) {sync_negative}}, sync_diff}
                        : BALANCE_ZERO;
    end else begin : g_no_sync
      assign sync_delta = BALANCE_ZERO;
    end
  endgenerate

  // CREDIT RETURN
  // A freed buffer, a dropped flit and a SYNC difference can land in one cycle, so
  // returns are summed in a balance and paid out one per cycle.
  wire drop_return = (DROP_CREDIT != 0) && rx_drop;

  reg [BALANCE_W-1:0] balance_reg;
  reg credit_reg;
  wire [BALANCE_W-1:0] balance_sum = balance_reg + sync_delta
                                   + {{(BALANCE_W - 1) {1'b0}}, rx_free}
                                   + {{(BALANCE_W - 1) {1'b0}}, drop_return};
  wire withheld = (CREDIT_SYNC != 0) && balance_sum[BALANCE_W-1];
  wire credit_next = !withheld && (balance_sum != BALANCE_ZERO);

  always @(posedge clk) begin
    if (!rst_n) begin
      balance_reg <= BALANCE_ZERO;
      credit_reg  <= 1'b0;
    end else begin
      balance_reg <= balance_sum - {{(BALANCE_W - 1) {1'b0}}, credit_next};
      credit_reg  <= credit_next;
    end
  end

  assign s_credit = credit_reg;

endmodule
