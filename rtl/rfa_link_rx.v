// Credited flit receiver with parity check and credit return for one fabric channel.
`include "rfa_widths.vh"
module rfa_link_rx #(
    parameter integer FLIT_W = `RFA_SNP_W,
    parameter integer CREDITS = `RFA_SNP_CREDITS,
    parameter integer DROP_BAD = 1,  // drop a flit with a parity error
    parameter integer DROP_CREDIT = 1,  // return a dropped flit's credit at once, never with SYNC
    parameter integer CREDIT_SYNC = 0,  // the sender also sends SYNC flits
    parameter integer KEEP_BALANCE = 1,  // 0: one return source, credit registered straight out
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
    output wire             rx_drop,       // flit dropped for parity or overfill

    // BUFFER
    input wire rx_free  // one buffer freed
);

  `include "rfa_defs.vh"

  localparam [BALANCE_W-1:0] BALANCE_ZERO = {BALANCE_W{1'b0}};
  localparam [BALANCE_W-1:0] BALANCE_ONE = {{(BALANCE_W - 1) {1'b0}}, 1'b1};
  localparam [BALANCE_W-1:0] BALANCE_CREDITS = CREDITS[BALANCE_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_CREDITS = CREDITS[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_DOUBLE = COUNT_CREDITS + COUNT_CREDITS;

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
  wire sync_good = s_valid && is_sync && !par_err;
  wire overfill;

  assign rx_drop  = s_valid && (((DROP_BAD != 0) && par_err) || overfill);
  assign rx_valid = s_valid && !rx_drop && !is_sync;

  // SYNC COUNT
  wire [BALANCE_W-1:0] sync_delta;
  wire sync_hold;  // no credit decided this cycle
  wire credit_next;
  reg credit_reg;
  wire drop_return = (DROP_CREDIT != 0) && rx_drop;

  generate
    if (CREDIT_SYNC != 0) begin : g_sync
      reg sync_valid_reg;
      reg [COUNT_W-1:0] sync_count_reg;
      reg [COUNT_W-1:0] sync_room_reg;  // lost flits the SYNC may claim back
      reg [COUNT_W-1:0] sync_spare_reg;  // credits the SYNC may withhold
      reg [COUNT_W-1:0] rcv_count_reg;
      reg [BALANCE_W-1:0] owed_reg;  // signed, counted flits not yet on the credit wire

      // A credit counts as returned in the cycle it is on the wire, so the owed count seen
      // here is the register less the credit register. The register itself then takes the
      // return from the credit register and never waits for the credit decision.
      wire [BALANCE_W-1:0] owed = owed_reg - {{(BALANCE_W - 1) {1'b0}}, credit_reg};
      wire owed_at_limit = !owed[BALANCE_W-1] && (owed >= BALANCE_CREDITS);
      wire [COUNT_W-1:0] room_owed = COUNT_CREDITS - owed[COUNT_W-1:0];
      wire [COUNT_W-1:0] spare_owed = COUNT_CREDITS + owed[COUNT_W-1:0];

      // The step of the SYNC before reaches the owed register one cycle late. Only that step
      // and the credit on the wire have moved the owed count since that SYNC arrived, so the
      // limits and the overfill check take its limits moved by both instead.
      wire [COUNT_W-1:0] sync_room_after;
      wire [COUNT_W-1:0] sync_spare_after;
      wire [COUNT_W-1:0] credit_count = {{(COUNT_W - 1) {1'b0}}, credit_reg};
      wire [COUNT_W-1:0] room = sync_valid_reg ? sync_room_after + credit_count : room_owed;
      wire [COUNT_W-1:0] spare = sync_valid_reg ? sync_spare_after - credit_count : spare_owed;

      // The sender holds no credit when it sends a SYNC, so CREDITS less the owed count is the
      // number of flits lost since the last one. A flit that arrives while every credit is
      // owed had no credit, and only a SYNC misread as a credited flit can do that.
      wire owed_full = sync_valid_reg ? (sync_room_after == COUNT_ZERO) && !credit_reg
                                      : owed_at_limit;

      // A behind step must be able to withhold every credit not yet on the wire when its SYNC
      // arrived, so no credit is decided in that cycle. A SYNC that repeats the count of a
      // SYNC in the cycle before never steps back, and it lets the credit go, so a mesh that
      // sends SYNCs back to back still gets its credits.
      wire sync_repeat = sync_valid_reg && (s_flit[SYNC_COUNT_LSB+:COUNT_W] == sync_count_reg);

      assign sync_hold = sync_good && !sync_repeat;

      assign overfill  = !par_err && !is_sync && owed_full;

      always @(posedge clk) begin
        if (!rst_n) begin
          sync_valid_reg <= 1'b0;
          sync_count_reg <= COUNT_ZERO;
          sync_room_reg  <= COUNT_ZERO;
          sync_spare_reg <= COUNT_ZERO;
        end else begin
          sync_valid_reg <= sync_good;
          sync_count_reg <= s_flit[SYNC_COUNT_LSB+:COUNT_W];
          sync_room_reg  <= room;
          sync_spare_reg <= spare;
        end
      end

      // A count ahead of R claims at most the flits that can have been lost, and a count
      // behind R withholds at most what keeps the owed count at or above -CREDITS.
      wire [COUNT_W-1:0] sync_diff = sync_count_reg - rcv_count_reg;
      wire sync_behind = sync_diff[COUNT_W-1];
      wire [COUNT_W-1:0] sync_back = COUNT_ZERO - sync_diff;
      wire sync_cut_ahead = sync_diff > sync_room_reg;
      wire sync_cut_behind = sync_back > sync_spare_reg;
      wire [COUNT_W-1:0] sync_take = sync_cut_ahead ? sync_room_reg : sync_diff;
      wire [COUNT_W-1:0] sync_keep = sync_cut_behind ? sync_spare_reg : sync_back;
      wire [COUNT_W-1:0] sync_step = sync_behind ? COUNT_ZERO - sync_keep : sync_take;
      wire [BALANCE_W-1:0] sync_step_wide = {
        {(BALANCE_W - COUNT_W) {sync_step[COUNT_W-1]}}, sync_step
      };

      assign sync_delta = sync_valid_reg ? sync_step_wide : BALANCE_ZERO;

      // Limits after the step, as room less the step and spare plus the step. A cut step
      // leaves them at 0 and 2 * CREDITS.
      wire [COUNT_W-1:0] room_moved = sync_room_reg - sync_diff;
      wire [COUNT_W-1:0] spare_moved = sync_spare_reg + sync_diff;

      assign sync_room_after = sync_behind ? (sync_cut_behind ? COUNT_DOUBLE : room_moved)
                                           : (sync_cut_ahead ? COUNT_ZERO : room_moved);
      assign sync_spare_after = sync_behind ? (sync_cut_behind ? COUNT_ZERO : spare_moved)
                                            : (sync_cut_ahead ? COUNT_DOUBLE : spare_moved);

      always @(posedge clk) begin
        if (!rst_n) begin
          rcv_count_reg <= COUNT_ZERO;
          owed_reg      <= BALANCE_ZERO;
        end else begin
          rcv_count_reg <= rcv_count_reg + sync_delta[COUNT_W-1:0]
                         + (rx_valid ? COUNT_ONE : COUNT_ZERO);
          owed_reg      <= owed_reg + sync_delta
                         + (rx_valid ? BALANCE_ONE : BALANCE_ZERO)
                         + (drop_return ? BALANCE_ONE : BALANCE_ZERO)
                         - (credit_reg ? BALANCE_ONE : BALANCE_ZERO);
        end
      end
    end else begin : g_no_sync
      assign overfill   = 1'b0;
      assign sync_delta = BALANCE_ZERO;
      assign sync_hold  = 1'b0;

      wire unused_ok = &{1'b0, sync_good};
    end
  endgenerate

  // CREDIT RETURN

  generate
    if (KEEP_BALANCE != 0) begin : g_balance
      // A freed buffer, a dropped flit and a SYNC difference can land in one cycle, so
      // returns are summed in a balance and paid out one per cycle.
      reg [BALANCE_W-1:0] balance_reg;
      wire [BALANCE_W-1:0] balance_sum = balance_reg + sync_delta
                                       + {{(BALANCE_W - 1) {1'b0}}, rx_free}
                                       + {{(BALANCE_W - 1) {1'b0}}, drop_return};
      wire withheld = (CREDIT_SYNC != 0) && balance_sum[BALANCE_W-1];

      assign credit_next = !withheld && !sync_hold && (balance_sum != BALANCE_ZERO);

      always @(posedge clk) begin
        if (!rst_n) begin
          balance_reg <= BALANCE_ZERO;
        end else begin
          balance_reg <= balance_sum - {{(BALANCE_W - 1) {1'b0}}, credit_next};
        end
      end
    end else begin : g_direct
      assign credit_next = rx_free;

      wire unused_ok = &{1'b0, sync_delta, drop_return, sync_hold};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= 1'b0;
    end else begin
      credit_reg <= credit_next;
    end
  end

  assign s_credit = credit_reg;

endmodule
