// Miss buffers of the coherence agent, with their acquire order and timeouts.
`include "rfa_widths.vh"
module rfa_coh_mb #(
    parameter integer NUM_MB       = `RFA_NUM_MB,
    parameter integer MB_INDEX_W   = (NUM_MB > 1) ? $clog2(NUM_MB) : 1,
    parameter integer NUM_SNP_SLOT = `RFA_NUM_SNP_SLOT,
    parameter integer TIMEOUT_W    = `RFA_MISS_TIMEOUT_W
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [TIMEOUT_W-1:0] cfg_miss_timeout,

    // ALLOCATION
    input  wire [`RFA_LINE_W-1:0] tr_miss_line,
    output wire                   co_mb_ok,
    input  wire                   ca_mb_alloc,
    input  wire [ `RFA_SET_W-1:0] ca_mb_set,
    input  wire [ `RFA_WAY_W-1:0] ca_mb_way,
    input  wire [`RFA_LINE_W-1:0] ca_mb_line,
    input  wire                   ca_vic_valid,
    input  wire [`RFA_LINE_W-1:0] ca_vic_line,
    input  wire [     NUM_MB-1:0] wb_free,
    input  wire [     NUM_MB-1:0] wb_free_next,
    input  wire                   miss_line_busy,
    input  wire                   wb_backlog,
    output wire [ MB_INDEX_W-1:0] alloc_slot,

    // YIELD WRITEBACK SLOT
    input  wire                   ca_yld_valid,
    input  wire [`RFA_LINE_W-1:0] ca_yld_line,
    input  wire                   yield_idle_next,  // no yield open in the next cycle
    output wire                   co_yld_ready,
    output wire [ MB_INDEX_W-1:0] yield_slot,
    input  wire                   yield_accept,

    // ACQUIRES
    output wire                   acq_valid,
    output wire [ MB_INDEX_W-1:0] acq_tag,
    output wire [`RFA_LINE_W-1:0] acq_line,
    output wire                   acq_credit_flag,
    input  wire                   acq_commit,

    // GRANT BEAT QUEUE HEAD
    input  wire [MB_INDEX_W-1:0] beat_slot,
    input  wire                  beat_number,
    output wire                  beat_wait,      // waiting for GRANT or RETRY
    output wire                  beat_second,    // beat 0 taken
    output wire                  beat_vic_pend,
    output wire [`RFA_SET_W-1:0] beat_set,
    output wire [`RFA_WAY_W-1:0] beat_way,
    input  wire                  grant_fill,

    // MESSAGE QUEUE HEAD
    input  wire [MB_INDEX_W-1:0] msg_slot,
    output wire                  msg_wait,    // first acquire sent, no answer taken yet
    output wire                  msg_park,    // waiting for CREDIT_GRANT
    input  wire                  retry_take,
    input  wire                  credit_take,

    // FILLS AND VICTIM READ-OUTS
    input wire                  fill_done,
    input wire                  fill_beat,
    input wire [MB_INDEX_W-1:0] fill_slot,
    input wire                  rdo_wb_return,
    input wire [MB_INDEX_W-1:0] rdo_wb_return_slot,

    // FILL WAIT OF HELD SNOOPS
    input  wire [                        NUM_SNP_SLOT-1:0] snp_look,
    input  wire [NUM_SNP_SLOT*(`RFA_SET_W+`RFA_WAY_W)-1:0] snp_hold_set_way,
    output reg  [                        NUM_SNP_SLOT-1:0] snp_fill_wait,

    // TIMEOUTS
    output wire                  co_tmo_valid,
    output wire [`RFA_SET_W-1:0] co_tmo_set,
    output wire [`RFA_WAY_W-1:0] co_tmo_way
);

  `include "rfa_defs.vh"

  localparam integer MB_STATE_W = 3;
  localparam integer SET_WAY_W = RFA_SET_W + RFA_WAY_W;
  localparam integer MB_COUNT_W = $clog2(NUM_MB + 1);
  localparam [NUM_MB-1:0] MB_ONE = 1;

  // MISS BUFFER STATES
  localparam [MB_STATE_W-1:0] MB_FREE = 0;
  localparam [MB_STATE_W-1:0] MB_ACQ = 1;  // ACQUIRE_UNIQUE not yet sent
  localparam [MB_STATE_W-1:0] MB_WAIT = 2;  // waiting for GRANT or RETRY
  localparam [MB_STATE_W-1:0] MB_BEAT1 = 3;  // beat 0 taken
  localparam [MB_STATE_W-1:0] MB_FILL = 4;  // beat 1 waiting for the cache
  localparam [MB_STATE_W-1:0] MB_PARK = 5;  // RETRY taken, waiting for CREDIT_GRANT
  localparam [MB_STATE_W-1:0] MB_RESEND = 6;  // resend with the credit flag not yet sent

  function [MB_INDEX_W-1:0] lowest_mb;
    input [NUM_MB-1:0] vector;
    integer k;
    begin
      lowest_mb = {MB_INDEX_W{1'b0}};
      for (k = NUM_MB - 1; k >= 0; k = k - 1) begin
        if (vector[k]) lowest_mb = k[MB_INDEX_W-1:0];
      end
    end
  endfunction

  // MISS BUFFERS
  reg  [       MB_STATE_W-1:0] mb_state_reg                               [0:NUM_MB-1];
  reg  [       MB_STATE_W-1:0] mb_state_next                              [0:NUM_MB-1];
  reg  [       RFA_LINE_W-1:0] mb_line_reg                                [0:NUM_MB-1];
  reg  [        RFA_SET_W-1:0] mb_set_reg                                 [0:NUM_MB-1];
  reg  [        RFA_WAY_W-1:0] mb_way_reg                                 [0:NUM_MB-1];
  reg  [        TIMEOUT_W-1:0] mb_timer_reg                               [0:NUM_MB-1];
  reg                          mb_timed_out_reg                           [0:NUM_MB-1];
  reg                          mb_tmo_pend_reg                            [0:NUM_MB-1];
  reg                          mb_vic_pend_reg                            [0:NUM_MB-1];
  reg                          mb_credited_reg                            [0:NUM_MB-1];

  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_MB*MB_STATE_W-1:0] mb_state_flat;  // read by the checker only
  wire [NUM_MB*RFA_LINE_W-1:0] mb_line_flat;  // read by the checker only
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;
  generate
    for (g = 0; g < NUM_MB; g = g + 1) begin : g_flat
      assign mb_state_flat[MB_STATE_W*g+:MB_STATE_W] = mb_state_reg[g];
      assign mb_line_flat[RFA_LINE_W*g+:RFA_LINE_W]  = mb_line_reg[g];
    end
  endgenerate

  reg [NUM_MB-1:0] mb_free_vec;
  reg [NUM_MB-1:0] mb_tmo_vec;

  always @(*) begin : p_mb_vectors
    integer i;
    for (i = 0; i < NUM_MB; i = i + 1) begin
      mb_free_vec[i] = (mb_state_reg[i] == MB_FREE);
      mb_tmo_vec[i]  = mb_tmo_pend_reg[i];
    end
  end

  // ALLOCATION
  // ca_mb_alloc is the registered acknowledge of the cycle before. Its buffer and the
  // writeback slot of a yield taken in the same cycle are written at the end of this one.
  wire [NUM_MB-1:0] avail = mb_free_vec & wb_free;
  wire [NUM_MB-1:0] avail_after_alloc = ca_mb_alloc ? (avail & (avail - MB_ONE)) : avail;

  assign alloc_slot = lowest_mb(avail);
  assign yield_slot = lowest_mb(avail_after_alloc);

  // ROOM FLAGS FOR THE NEXT CYCLE
  // An acknowledge of this cycle is seen only in the next, and takes its buffer at the end
  // of that one, together with a yield taken then. So the yield flag keeps a buffer for it
  // whenever co_mb_ok allowed it. A waiting yield keeps a buffer back from the misses, so
  // a stream of misses cannot starve it.
  reg              mb_ok_reg;
  reg              yield_ready_reg;
  reg [NUM_MB-1:0] mb_free_next;

  always @(*) begin : p_free_next
    integer i;
    for (i = 0; i < NUM_MB; i = i + 1) begin
      mb_free_next[i] = (mb_state_next[i] == MB_FREE);
    end
  end

  wire [NUM_MB-1:0] avail_next = mb_free_next & wb_free_next;
  wire room_one = |avail_next;
  wire room_two = |(avail_next & (avail_next - MB_ONE));
  wire ack_possible = mb_ok_reg && !ca_mb_alloc;
  wire yield_want = yield_idle_next && ca_yld_valid && !yield_accept;

  // The line compare covers the victim and the yield line that enter a writeback slot at
  // the end of this cycle, because the cache may acknowledge this line in the next one.
  wire vic_alloc = ca_mb_alloc && ca_vic_valid;
  wire miss_vic_match = vic_alloc && (ca_vic_line == tr_miss_line);
  wire miss_yield_match = yield_accept && (ca_yld_line == tr_miss_line);
  wire line_busy = miss_line_busy || miss_vic_match || miss_yield_match;

  wire yield_ready_next = yield_want && !wb_backlog && (ack_possible ? room_two : room_one);

  always @(posedge clk) begin
    if (!rst_n) begin
      mb_ok_reg       <= 1'b0;
      yield_ready_reg <= 1'b0;
    end else begin
      mb_ok_reg       <= !line_busy && !wb_backlog && (yield_want ? room_two : room_one);
      yield_ready_reg <= yield_ready_next;
    end
  end

  assign co_mb_ok     = mb_ok_reg;
  assign co_yld_ready = yield_ready_reg;

  // GRANT CHANNEL HEADS
  wire [MB_STATE_W-1:0] beat_state = mb_state_reg[beat_slot];
  wire [MB_STATE_W-1:0] msg_state = mb_state_reg[msg_slot];

  assign beat_wait     = (beat_state == MB_WAIT);
  assign beat_second   = (beat_state == MB_BEAT1);
  assign beat_vic_pend = mb_vic_pend_reg[beat_slot];
  assign beat_set      = mb_set_reg[beat_slot];
  assign beat_way      = mb_way_reg[beat_slot];
  assign msg_wait      = (msg_state == MB_WAIT) && !mb_credited_reg[msg_slot];
  assign msg_park      = (msg_state == MB_PARK);

  // ACQUIRE QUEUES
  // Resends go before first acquires, and each class leaves in the order it entered. A
  // buffer taken this cycle sends its ACQUIRE_UNIQUE at once when both queues are empty.
  wire                  resend_empty;
  wire                  first_empty;
  wire [MB_INDEX_W-1:0] resend_head;
  wire [MB_INDEX_W-1:0] first_head;
  wire                  resend_wait = !resend_empty;
  wire                  acq_waiting = resend_wait || !first_empty;
  wire [MB_INDEX_W-1:0] acq_waiting_tag = resend_wait ? resend_head : first_head;
  wire                  acq_at_alloc = acq_commit && !acq_waiting;
  wire                  first_push = ca_mb_alloc && !acq_at_alloc;
  wire                  first_pop = acq_commit && !resend_wait && !first_empty;
  wire                  resend_pop = acq_commit && resend_wait;

  /* verilator lint_off UNUSEDSIGNAL */
  wire                  resend_full;  // read by the checker only, a buffer is queued once
  wire                  first_full;  // read by the checker only
  wire [MB_COUNT_W-1:0] resend_count;  // read by the checker only
  wire [MB_COUNT_W-1:0] first_count;  // read by the checker only
  /* verilator lint_on UNUSEDSIGNAL */

  rfa_fifo #(
      .DEPTH(NUM_MB),
      .WIDTH(MB_INDEX_W)
  ) u_resend_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (credit_take),
      .push_data(msg_slot),
      .pop      (resend_pop),
      .head     (resend_head),
      .full     (resend_full),
      .empty    (resend_empty),
      .count    (resend_count)
  );

  rfa_fifo #(
      .DEPTH(NUM_MB),
      .WIDTH(MB_INDEX_W)
  ) u_first_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (first_push),
      .push_data(alloc_slot),
      .pop      (first_pop),
      .head     (first_head),
      .full     (first_full),
      .empty    (first_empty),
      .count    (first_count)
  );

  assign acq_valid       = acq_waiting || ca_mb_alloc;
  assign acq_tag         = acq_waiting ? acq_waiting_tag : alloc_slot;
  assign acq_line        = acq_waiting ? mb_line_reg[acq_waiting_tag] : ca_mb_line;
  assign acq_credit_flag = resend_wait;

  // MISS BUFFER UPDATE
  always @(*) begin : p_mb_next
    integer i;
    for (i = 0; i < NUM_MB; i = i + 1) begin
      mb_state_next[i] = mb_state_reg[i];
      if (ca_mb_alloc && (alloc_slot == i[MB_INDEX_W-1:0])) begin
        mb_state_next[i] = acq_at_alloc ? MB_WAIT : MB_ACQ;
      end else if (acq_commit && (acq_tag == i[MB_INDEX_W-1:0])) begin
        mb_state_next[i] = MB_WAIT;
      end else if (grant_fill && (beat_slot == i[MB_INDEX_W-1:0])) begin
        mb_state_next[i] = beat_number ? MB_FILL : MB_BEAT1;
      end else if (retry_take && (msg_slot == i[MB_INDEX_W-1:0])) begin
        mb_state_next[i] = MB_PARK;
      end else if (credit_take && (msg_slot == i[MB_INDEX_W-1:0])) begin
        mb_state_next[i] = MB_RESEND;
      end else if (fill_done && fill_beat && (fill_slot == i[MB_INDEX_W-1:0])) begin
        mb_state_next[i] = MB_FREE;
      end
    end
  end

  // TIMEOUTS
  // The timer runs from the ACQUIRE_UNIQUE, restarts at the resend, and fires once per
  // buffer. The buffer stays until its late grant.
  wire                  tmo_any = |mb_tmo_vec;
  wire [MB_INDEX_W-1:0] tmo_slot = lowest_mb(mb_tmo_vec);
  reg  [    NUM_MB-1:0] tmo_fire;

  always @(*) begin : p_timeout_check
    integer i;
    for (i = 0; i < NUM_MB; i = i + 1) begin
      tmo_fire[i] = ((mb_state_reg[i] == MB_WAIT) || (mb_state_reg[i] == MB_PARK)
                  || (mb_state_reg[i] == MB_RESEND)) && !mb_timed_out_reg[i]
                  && (cfg_miss_timeout != {TIMEOUT_W{1'b0}})
                  && (mb_timer_reg[i] >= cfg_miss_timeout);
    end
  end

  always @(posedge clk) begin : p_mb_update
    integer i;
    for (i = 0; i < NUM_MB; i = i + 1) begin
      if (!rst_n) begin
        mb_state_reg[i]     <= MB_FREE;
        mb_timer_reg[i]     <= {TIMEOUT_W{1'b0}};
        mb_timed_out_reg[i] <= 1'b0;
        mb_tmo_pend_reg[i]  <= 1'b0;
        mb_vic_pend_reg[i]  <= 1'b0;
        mb_credited_reg[i]  <= 1'b0;
      end else begin
        mb_state_reg[i] <= mb_state_next[i];

        if ((ca_mb_alloc && (alloc_slot == i[MB_INDEX_W-1:0]))
            || (acq_commit && (acq_tag == i[MB_INDEX_W-1:0]))) begin
          mb_timer_reg[i] <= {TIMEOUT_W{1'b0}};
        end else if (mb_timer_reg[i] != {TIMEOUT_W{1'b1}}) begin
          mb_timer_reg[i] <= mb_timer_reg[i] + 1'b1;
        end

        if (ca_mb_alloc && (alloc_slot == i[MB_INDEX_W-1:0])) begin
          mb_timed_out_reg[i] <= 1'b0;
        end else if (tmo_fire[i]) begin
          mb_timed_out_reg[i] <= 1'b1;
        end

        if (tmo_fire[i]) begin
          mb_tmo_pend_reg[i] <= 1'b1;
        end else if (tmo_slot == i[MB_INDEX_W-1:0]) begin
          mb_tmo_pend_reg[i] <= 1'b0;
        end

        if (ca_mb_alloc && (alloc_slot == i[MB_INDEX_W-1:0])) begin
          mb_credited_reg[i] <= 1'b0;
        end else if (resend_pop && (acq_tag == i[MB_INDEX_W-1:0])) begin
          mb_credited_reg[i] <= 1'b1;
        end

        if (ca_mb_alloc && (alloc_slot == i[MB_INDEX_W-1:0])) begin
          mb_vic_pend_reg[i] <= ca_vic_valid;
        end else if (rdo_wb_return && (rdo_wb_return_slot == i[MB_INDEX_W-1:0])) begin
          mb_vic_pend_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin : p_mb_fields
    integer i;
    for (i = 0; i < NUM_MB; i = i + 1) begin
      if (ca_mb_alloc && (alloc_slot == i[MB_INDEX_W-1:0])) begin
        mb_line_reg[i] <= ca_mb_line;
        mb_set_reg[i]  <= ca_mb_set;
        mb_way_reg[i]  <= ca_mb_way;
      end
    end
  end

  reg                 tmo_valid_reg;
  reg [RFA_SET_W-1:0] tmo_set_reg;
  reg [RFA_WAY_W-1:0] tmo_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tmo_valid_reg <= 1'b0;
    end else begin
      tmo_valid_reg <= tmo_any;
    end
  end

  always @(posedge clk) begin
    tmo_set_reg <= mb_set_reg[tmo_slot];
    tmo_way_reg <= mb_way_reg[tmo_slot];
  end

  assign co_tmo_valid = tmo_valid_reg;
  assign co_tmo_set   = tmo_set_reg;
  assign co_tmo_way   = tmo_way_reg;

  // FILL WAIT
  // A snoop held on an outstanding acquire asks for its read-out only after the fill has
  // left the miss buffer. Asked earlier, it would sit in the read-out register while the
  // cache waits for that fill, and victim read-outs that other grants wait for would queue
  // behind it.
  //
  // The buffers a slot waits for are fixed in the cycle after its tag lookup, when the
  // slot's {set, way} is first registered. A buffer allocated on the way after that is not
  // waited for, so a run of allocations on a held way cannot keep the snoop read-out behind
  // writeback read-outs.
  localparam integer WAIT_W = NUM_SNP_SLOT * NUM_MB;

  reg [NUM_SNP_SLOT-1:0] look_done_reg;
  reg [      WAIT_W-1:0] fill_mask_reg;
  reg [      WAIT_W-1:0] fill_mask_next;
  reg [      WAIT_W-1:0] way_busy;

  always @(*) begin : p_fill_wait
    integer s;
    integer i;
    for (s = 0; s < NUM_SNP_SLOT; s = s + 1) begin
      for (i = 0; i < NUM_MB; i = i + 1) begin
        way_busy[NUM_MB*s+i] = !mb_free_vec[i]
            && ({mb_set_reg[i], mb_way_reg[i]} == snp_hold_set_way[SET_WAY_W*s+:SET_WAY_W]);
        fill_mask_next[NUM_MB*s+i] = look_done_reg[s]
            ? way_busy[NUM_MB*s+i] : (fill_mask_reg[NUM_MB*s+i] && !mb_free_vec[i]);
      end
      snp_fill_wait[s] = |fill_mask_next[NUM_MB*s+:NUM_MB];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      look_done_reg <= {NUM_SNP_SLOT{1'b0}};
      fill_mask_reg <= {WAIT_W{1'b0}};
    end else begin
      look_done_reg <= snp_look;
      fill_mask_reg <= fill_mask_next;
    end
  end

endmodule
