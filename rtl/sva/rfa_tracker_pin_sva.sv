// Chain pins of the ways that tracker chains wait on for their fill.
`include "rfa_widths.vh"

module rfa_tracker_pin_sva #(
    parameter integer NUM_CHAIN    = `RFA_NUM_TRK,
    parameter integer NUM_WAYS_ALL = `RFA_NUM_SET * `RFA_NUM_WAY
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [           NUM_CHAIN-1:0] ch_valid_reg,
    input wire [         2*NUM_CHAIN-1:0] ch_state_reg,
    input wire [           NUM_CHAIN-1:0] ch_has_way_reg,
    input wire [NUM_CHAIN*`RFA_SET_W-1:0] ch_set_reg,
    input wire [NUM_CHAIN*`RFA_WAY_W-1:0] ch_way_reg,
    input wire [        NUM_WAYS_ALL-1:0] chain_pin
);

  localparam integer SET_W = `RFA_SET_W;
  localparam integer WAY_W = `RFA_WAY_W;
  localparam [1:0] LS_READY = 2'd0;
  localparam [1:0] LS_FILL = 2'd1;

  // CHAINS ON A WAY KEEP ITS PIN
  // A chain that holds its line or waits for its fill must keep the chain pin of its way,
  // or a second miss can take the way from under it. A read-out clears the pin one cycle
  // before its LOST event reaches the chain, so the pin may be missing for one cycle only.
  reg     [NUM_CHAIN-1:0] unpinned;
  reg     [NUM_CHAIN-1:0] unpinned_reg;
  reg     [          1:0] line_state;
  integer                 c;

  always @(*) begin
    for (c = 0; c < NUM_CHAIN; c = c + 1) begin
      line_state = ch_state_reg[2*c+:2];
      unpinned[c] = ch_valid_reg[c] && ch_has_way_reg[c]
          && ((line_state == LS_READY) || (line_state == LS_FILL))
          && !chain_pin[{ch_set_reg[c*SET_W+:SET_W], ch_way_reg[c*WAY_W+:WAY_W]}];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      unpinned_reg <= '0;
    end else begin
      unpinned_reg <= unpinned;
    end
  end

  a_chain_way_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) (unpinned & unpinned_reg) == '0);

endmodule

bind rfa_top rfa_tracker_pin_sva u_rfa_tracker_pin_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ch_valid_reg  (u_tracker.u_chain.ch_valid_reg),
    .ch_state_reg  (u_tracker.u_chain.ch_state_reg),
    .ch_has_way_reg(u_tracker.u_chain.ch_has_way_reg),
    .ch_set_reg    (u_tracker.u_chain.ch_set_reg),
    .ch_way_reg    (u_tracker.u_chain.ch_way_reg),
    .chain_pin     (u_cache.u_tags.chain_pin_reg)
);
