// Assertions for rfa_coh_mb.
`include "rfa_widths.vh"
module rfa_coh_mb_sva #(
    parameter integer NUM_MB     = 16,
    parameter integer STATE_W    = 3,
    parameter integer MB_INDEX_W = 4
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          ca_mb_alloc,
    input wire [            NUM_MB-1:0] avail,
    input wire                          yield_accept,
    input wire [            NUM_MB-1:0] avail_after_alloc,
    input wire [    NUM_MB*STATE_W-1:0] mb_state_flat,
    input wire [NUM_MB*`RFA_LINE_W-1:0] mb_line_flat,
    input wire                          acq_commit,
    input wire [        MB_INDEX_W-1:0] acq_tag,
    input wire                          acq_credit_flag,
    input wire [        MB_INDEX_W-1:0] alloc_slot
);

  localparam [STATE_W-1:0] MB_ACQ = 1;
  localparam [STATE_W-1:0] MB_RESEND = 6;

  // ALLOCATION
  // The allocation and a yield taken in its cycle each find a buffer with a free
  // writeback slot, although neither was known when the room flags were registered.
  a_alloc_has_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) ca_mb_alloc |-> (avail != '0));

  a_yield_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) yield_accept |-> (avail_after_alloc != '0));

  // ACQUIRE ORDER
  // Each buffer is stamped with the cycle it entered its state, so a buffer in ACQ or
  // RESEND carries the cycle it entered its class. A buffer allocated and sent in one cycle
  // never enters ACQ and is the youngest first acquire. An acquire leaves only when no
  // buffer of its class that entered earlier still waits, and a first acquire only when no
  // resend waits.
  reg [31:0] cycle_reg;
  reg [31:0] stamp_reg[0:NUM_MB-1];
  reg [STATE_W-1:0] state_seen_reg[0:NUM_MB-1];
  reg [31:0] stamp_now[0:NUM_MB-1];
  reg older_waiting;
  integer n;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg <= '0;
      for (n = 0; n < NUM_MB; n = n + 1) begin
        stamp_reg[n]      <= '0;
        state_seen_reg[n] <= '0;
      end
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
      for (n = 0; n < NUM_MB; n = n + 1) begin
        stamp_reg[n]      <= stamp_now[n];
        state_seen_reg[n] <= mb_state_flat[STATE_W*n+:STATE_W];
      end
    end
  end

  always @(*) begin
    for (n = 0; n < NUM_MB; n = n + 1) begin
      stamp_now[n] = (mb_state_flat[STATE_W*n+:STATE_W] != state_seen_reg[n]) ? cycle_reg
                                                                               : stamp_reg[n];
    end
  end

  wire [STATE_W-1:0] send_class = acq_credit_flag ? MB_RESEND : MB_ACQ;
  wire [STATE_W-1:0] send_state = mb_state_flat[STATE_W*acq_tag+:STATE_W];
  wire send_fresh = !acq_credit_flag && (send_state != MB_ACQ);

  always @(*) begin
    older_waiting = 1'b0;
    for (n = 0; n < NUM_MB; n = n + 1) begin
      if ((n[MB_INDEX_W-1:0] != acq_tag) && (mb_state_flat[STATE_W*n+:STATE_W] == send_class)
          && (send_fresh || (stamp_now[n] < stamp_now[acq_tag]))) begin
        older_waiting = 1'b1;
      end
      if (!acq_credit_flag && (mb_state_flat[STATE_W*n+:STATE_W] == MB_RESEND)) begin
        older_waiting = 1'b1;
      end
    end
  end

  a_acquire_in_class_order :
  assert property (@(posedge clk) disable iff (!rst_n) acq_commit |-> !older_waiting);

  // A resend is a buffer in RESEND, and a first acquire that never entered ACQ is the
  // buffer allocated in this cycle.
  a_acquire_offer_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_commit |-> (acq_credit_flag ? (send_state == MB_RESEND) : (!send_fresh || (acq_tag == alloc_slot))));

  c_resend_passes_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      acq_commit && acq_credit_flag && (mb_state_flat[STATE_W*alloc_slot+:STATE_W] == MB_ACQ));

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
    .NUM_MB    (NUM_MB),
    .STATE_W   (MB_STATE_W),
    .MB_INDEX_W(MB_INDEX_W)
) u_rfa_coh_mb_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ca_mb_alloc      (ca_mb_alloc),
    .avail            (avail),
    .yield_accept     (yield_accept),
    .avail_after_alloc(avail_after_alloc),
    .mb_state_flat    (mb_state_flat),
    .mb_line_flat     (mb_line_flat),
    .acq_commit       (acq_commit),
    .acq_tag          (acq_tag),
    .acq_credit_flag  (acq_credit_flag),
    .alloc_slot       (alloc_slot)
);
