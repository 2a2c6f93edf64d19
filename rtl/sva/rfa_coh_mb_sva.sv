// Assertions for rfa_coh_mb.
`include "rfa_widths.vh"
module rfa_coh_mb_sva #(
    parameter integer NUM_MB  = 16,
    parameter integer STATE_W = 3
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          ca_mb_alloc,
    input wire [            NUM_MB-1:0] avail,
    input wire                          yield_accept,
    input wire [            NUM_MB-1:0] avail_after_alloc,
    input wire [    NUM_MB*STATE_W-1:0] mb_state_flat,
    input wire [NUM_MB*`RFA_LINE_W-1:0] mb_line_flat
);

  // ALLOCATION
  // The allocation and a yield taken in its cycle each find a buffer with a free
  // writeback slot, although neither was known when the room flags were registered.
  a_alloc_has_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) ca_mb_alloc |-> (avail != '0));

  a_yield_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) yield_accept |-> (avail_after_alloc != '0));

  // ONE ACQUIRE PER LINE
  genvar i;
  genvar j;
  generate
    for (i = 0; i < NUM_MB; i = i + 1) begin : g_state
      a_state_legal :
      assert property (@(posedge clk) disable iff (!rst_n) mb_state_flat[STATE_W*i+:STATE_W] != '1);
      for (j = i + 1; j < NUM_MB; j = j + 1) begin : g_pair
        a_one_acquire_per_line :
        assert property (@(posedge clk) disable iff (!rst_n)
            !((mb_state_flat[STATE_W*i+:STATE_W] != '0) && (mb_state_flat[STATE_W*j+:STATE_W] != '0)
            && (mb_line_flat[`RFA_LINE_W*i+:`RFA_LINE_W] == mb_line_flat[`RFA_LINE_W*j+:`RFA_LINE_W])));
      end
    end
  endgenerate

endmodule

bind rfa_coh_mb rfa_coh_mb_sva #(
    .NUM_MB (NUM_MB),
    .STATE_W(MB_STATE_W)
) u_rfa_coh_mb_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ca_mb_alloc      (ca_mb_alloc),
    .avail            (avail),
    .yield_accept     (yield_accept),
    .avail_after_alloc(avail_after_alloc),
    .mb_state_flat    (mb_state_flat),
    .mb_line_flat     (mb_line_flat)
);
