// Per-line chain table of the tracker: chain state and its update.
`include "rfa_widths.vh"

module rfa_tracker_chain #(
    parameter integer NUM_ENTRY   = `RFA_NUM_TRK,
    parameter integer ENTRY_W     = $clog2(NUM_ENTRY),
    parameter integer WAY_STATE_W = 3,
    parameter integer NUM_EVENT   = 3,
    parameter integer NUM_HOLD    = 2,
    parameter integer ASK_W       = 2
) (
    input wire clk,
    input wire rst_n,

    // LINE LOOKUP (I1) AND LOOKUP RECORD (I3)
    input wire                   lk_valid,
    input wire [`RFA_LINE_W-1:0] lk_line,
    input wire                   ca_lk_hit,
    input wire [ `RFA_SET_W-1:0] ca_lk_set,
    input wire [ `RFA_WAY_W-1:0] ca_lk_way,
    input wire [WAY_STATE_W-1:0] ca_lk_state,

    // ADMISSION (I2) AND ALLOCATION (I3)
    input  wire               lk_admit,
    output wire               chain_avail_one,  // chain slots free after this cycle
    output wire               chain_avail_two,
    input  wire               alloc_valid,
    input  wire [ENTRY_W-1:0] alloc_entry,
    output wire [ENTRY_W-1:0] alloc_chain,
    output wire               alloc_is_head,
    output wire [ENTRY_W-1:0] link_tail,        // tail the new entry links behind
    output wire               link_behind,      // while it is still queued

    // ISSUE
    input  wire                       pick_valid,
    input  wire [        ENTRY_W-1:0] pick_chain,
    input  wire                       pick_is_tail,
    output wire [     `RFA_SET_W-1:0] pick_set,
    output wire [     `RFA_WAY_W-1:0] pick_way,
    output wire [      NUM_ENTRY-1:0] chain_issue_ok,
    output wire [NUM_ENTRY*ASK_W-1:0] chain_ask,

    // MISS REQUEST
    input  wire                    miss_pick_valid,
    input  wire [     ENTRY_W-1:0] miss_pick_chain,
    input  wire                    miss_other_valid,
    input  wire [     ENTRY_W-1:0] miss_other_chain,
    output wire                    miss_last_valid,
    output wire [     ENTRY_W-1:0] miss_last_chain,
    output wire                    tr_miss_valid,
    output wire [ `RFA_LINE_W-1:0] tr_miss_line,
    output wire                    tr_miss_new,
    input  wire [`RFA_NUM_SET-1:0] ca_set_usable,
    input  wire                    ca_miss_ack,
    input  wire [  `RFA_SET_W-1:0] ca_miss_set,
    input  wire [  `RFA_WAY_W-1:0] ca_miss_way,

    // SET PRESSURE
    input  wire                  wait_pick_valid,
    input  wire [   ENTRY_W-1:0] wait_pick_chain,
    input  wire                  yield_pick_any,
    input  wire [   ENTRY_W-1:0] yield_pick_chain,
    output wire                  tr_press_valid,
    output wire [`RFA_SET_W-1:0] tr_press_set,
    output wire [`RFA_WAY_W-1:0] tr_press_way,

    // READ-OUT SET
    input  wire [`RFA_SET_W-1:0] co_rdo_set,
    output wire                  tr_rdo_wait, // a chain of that set waits for a way

    // ENTRY RELEASE
    input wire               rs_free_valid,
    input wire [ENTRY_W-1:0] free_chain,
    input wire               tret_handshake,
    input wire [ENTRY_W-1:0] tret_chain,

    // CACHE EVENTS
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [           NUM_EVENT-1:0] ca_ev_valid,
    input wire [NUM_EVENT*`RFA_SET_W-1:0] ca_ev_set,
    input wire [NUM_EVENT*`RFA_WAY_W-1:0] ca_ev_way,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                            ca_ev_lost_yield,

    // CHAIN END
    output wire                  tr_chain_end_valid,
    output wire [`RFA_SET_W-1:0] tr_chain_end_set,
    output wire [`RFA_WAY_W-1:0] tr_chain_end_way,

    // SNOOP AND YIELD HOLD
    input  wire [           NUM_HOLD-1:0] ca_hold_valid,
    input  wire [NUM_HOLD*`RFA_SET_W-1:0] ca_hold_set,
    input  wire [NUM_HOLD*`RFA_WAY_W-1:0] ca_hold_way,
    input  wire                           co_hold_valid,
    input  wire [         `RFA_SET_W-1:0] co_hold_set,
    input  wire [         `RFA_WAY_W-1:0] co_hold_way,
    output wire                           tr_hold_done_valid,
    output wire [         `RFA_SET_W-1:0] tr_hold_done_set,
    output wire [         `RFA_WAY_W-1:0] tr_hold_done_way,

    // MISS TIMEOUT
    input  wire                  co_tmo_valid,
    input  wire [`RFA_SET_W-1:0] co_tmo_set,
    input  wire [`RFA_WAY_W-1:0] co_tmo_way,
    output wire                  tmo_any,       // a timeout removes the queued entries
    output wire [   ENTRY_W-1:0] tmo_chain      // of this chain
);

  `include "rfa_defs.vh"

  localparam integer N = NUM_ENTRY;
  localparam integer LINE_W = RFA_LINE_W;
  localparam integer SET_W = RFA_SET_W;
  localparam integer WAY_W = RFA_WAY_W;
  localparam integer COUNT_W = $clog2(NUM_ENTRY + 1);

  // Cache event channels
  localparam integer EV_FILL = 0;
  localparam integer EV_LOST = 1;

  // Chain line states
  localparam integer LS_W = 2;
  localparam [LS_W-1:0] LS_READY = 2'd0;  // line held, atomics may run
  localparam [LS_W-1:0] LS_FILL = 2'd1;  // waiting for FILL_DONE
  localparam [LS_W-1:0] LS_LOST = 2'd2;  // waiting for LOST
  localparam [LS_W-1:0] LS_NEED = 2'd3;  // asks for a line

  // Chain hold states
  localparam integer HOLD_W = 2;
  localparam [HOLD_W-1:0] HOLD_NONE = 2'd0;
  localparam [HOLD_W-1:0] HOLD_PEND = 2'd1;  // budget counted at the fill
  localparam [HOLD_W-1:0] HOLD_RUN = 2'd2;
  localparam [HOLD_W-1:0] HOLD_DONE = 2'd3;

  localparam integer BUDGET_W = $clog2(RFA_HOLD_OPS + 1);
  localparam [BUDGET_W-1:0] BUDGET_MAX = RFA_HOLD_OPS[BUDGET_W-1:0];
  localparam [BUDGET_W-1:0] BUDGET_ONE = {{(BUDGET_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_HOLD = RFA_HOLD_OPS[COUNT_W-1:0];

  // CHAIN STATE
  reg  [         N-1:0] ch_valid_reg;
  reg  [  N*LINE_W-1:0] ch_line_reg;
  reg  [   N*SET_W-1:0] ch_set_reg;
  reg  [   N*WAY_W-1:0] ch_way_reg;
  reg  [         N-1:0] ch_has_way_reg;
  reg  [    N*LS_W-1:0] ch_state_reg;
  reg  [  N*HOLD_W-1:0] ch_hold_reg;
  reg  [N*BUDGET_W-1:0] ch_budget_reg;
  reg  [         N-1:0] ch_head_valid_reg;
  reg  [ N*ENTRY_W-1:0] ch_tail_reg;
  reg  [ N*COUNT_W-1:0] ch_live_reg;
  reg  [ N*COUNT_W-1:0] ch_queued_reg;
  reg  [         N-1:0] ch_done_req_reg;
  reg  [         N-1:0] ch_hold_ack_reg;  // rfa_coh has sent the hold, a done may go back

  reg  [         N-1:0] ch_valid_next;
  reg  [  N*LINE_W-1:0] ch_line_next;
  reg  [   N*SET_W-1:0] ch_set_next;
  reg  [   N*WAY_W-1:0] ch_way_next;
  reg  [         N-1:0] ch_has_way_next;
  reg  [    N*LS_W-1:0] ch_state_next;
  reg  [  N*HOLD_W-1:0] ch_hold_next;
  reg  [N*BUDGET_W-1:0] ch_budget_next;
  reg  [         N-1:0] ch_head_valid_next;
  reg  [ N*ENTRY_W-1:0] ch_tail_next;
  reg  [ N*COUNT_W-1:0] ch_live_next;
  reg  [ N*COUNT_W-1:0] ch_queued_next;
  reg  [         N-1:0] ch_done_req_next;
  reg  [         N-1:0] ch_hold_ack_next;

  // LOOKUP, I2 AND I3 STAGES
  wire [         N-1:0] i2_hold_chain;
  wire                  i3_start_reg;
  wire [   ENTRY_W-1:0] i3_chain;
  wire [    LINE_W-1:0] i3_line_reg;
  wire                  i3_has_way;
  wire [      LS_W-1:0] i3_state;
  wire [    HOLD_W-1:0] i3_hold;
  wire [         N-1:0] end_pick_onehot;

  rfa_tracker_lookup #(
      .NUM_ENTRY  (NUM_ENTRY),
      .ENTRY_W    (ENTRY_W),
      .WAY_STATE_W(WAY_STATE_W),
      .LS_W       (LS_W),
      .HOLD_W     (HOLD_W)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .lk_valid       (lk_valid),
      .lk_line        (lk_line),
      .ca_lk_hit      (ca_lk_hit),
      .ca_lk_state    (ca_lk_state),
      .lk_admit       (lk_admit),
      .alloc_valid    (alloc_valid),
      .ch_valid_reg   (ch_valid_reg),
      .ch_line_reg    (ch_line_reg),
      .end_pick_onehot(end_pick_onehot),
      .i2_hold_chain  (i2_hold_chain),
      .chain_avail_one(chain_avail_one),
      .chain_avail_two(chain_avail_two),
      .i3_start_reg   (i3_start_reg),
      .i3_line_reg    (i3_line_reg),
      .i3_chain       (i3_chain),
      .i3_has_way     (i3_has_way),
      .i3_state       (i3_state),
      .i3_hold        (i3_hold)
  );

  // CHAIN REQUESTS
  wire miss_ack;

  rfa_tracker_ask #(
      .NUM_ENTRY(NUM_ENTRY),
      .ENTRY_W  (ENTRY_W),
      .ASK_W    (ASK_W),
      .LS_W     (LS_W),
      .HOLD_W   (HOLD_W)
  ) u_ask (
      .clk              (clk),
      .rst_n            (rst_n),
      .ch_valid_reg     (ch_valid_reg),
      .ch_line_reg      (ch_line_reg),
      .ch_set_reg       (ch_set_reg),
      .ch_way_reg       (ch_way_reg),
      .ch_has_way_reg   (ch_has_way_reg),
      .ch_state_reg     (ch_state_reg),
      .ch_hold_reg      (ch_hold_reg),
      .ch_head_valid_reg(ch_head_valid_reg),
      .chain_issue_ok   (chain_issue_ok),
      .chain_ask        (chain_ask),
      .miss_pick_valid  (miss_pick_valid),
      .miss_pick_chain  (miss_pick_chain),
      .miss_other_valid (miss_other_valid),
      .miss_other_chain (miss_other_chain),
      .ca_set_usable    (ca_set_usable),
      .ca_miss_ack      (ca_miss_ack),
      .miss_ack         (miss_ack),
      .last_valid_reg   (miss_last_valid),
      .last_chain_reg   (miss_last_chain),
      .tr_miss_valid    (tr_miss_valid),
      .tr_miss_line     (tr_miss_line),
      .tr_miss_new      (tr_miss_new),
      .wait_pick_valid  (wait_pick_valid),
      .wait_pick_chain  (wait_pick_chain),
      .yield_pick_any   (yield_pick_any),
      .yield_pick_chain (yield_pick_chain),
      .tr_press_valid   (tr_press_valid),
      .tr_press_set     (tr_press_set),
      .tr_press_way     (tr_press_way),
      .co_rdo_set       (co_rdo_set),
      .tr_rdo_wait      (tr_rdo_wait)
  );

  // HOLD AND TIMEOUT MATCHES, CHAIN END AND HOLD DONE
  reg  [N-1:0] ch_fill_wait;
  wire [N-1:0] hold_hit;
  wire [N-1:0] arm_hit;
  wire [N-1:0] tmo_hit;
  wire [N-1:0] hold_direct;
  wire         done_load;
  wire [N-1:0] done_pick_onehot;

  always @(*) begin : fill_wait
    integer c;
    for (c = 0; c < N; c = c + 1) begin
      ch_fill_wait[c] = ch_valid_reg[c] && (ch_state_reg[c*LS_W+:LS_W] == LS_FILL);
    end
  end

  rfa_tracker_end #(
      .NUM_ENTRY(NUM_ENTRY),
      .ENTRY_W  (ENTRY_W),
      .NUM_HOLD (NUM_HOLD),
      .COUNT_W  (COUNT_W)
  ) u_end (
      .clk               (clk),
      .rst_n             (rst_n),
      .ch_valid_reg      (ch_valid_reg),
      .ch_set_reg        (ch_set_reg),
      .ch_way_reg        (ch_way_reg),
      .ch_has_way_reg    (ch_has_way_reg),
      .ch_has_way_next   (ch_has_way_next),
      .ch_fill_wait      (ch_fill_wait),
      .ch_live_reg       (ch_live_reg),
      .ch_done_req_reg   (ch_done_req_reg),
      .ch_hold_ack_reg   (ch_hold_ack_reg),
      .alloc_valid       (alloc_valid),
      .i3_start_reg      (i3_start_reg),
      .i3_chain          (i3_chain),
      .start_set         (ca_lk_set),
      .start_way         (ca_lk_way),
      .start_has_way     (i3_has_way),
      .i2_hold_chain     (i2_hold_chain),
      .ca_hold_valid     (ca_hold_valid),
      .ca_hold_set       (ca_hold_set),
      .ca_hold_way       (ca_hold_way),
      .co_hold_valid     (co_hold_valid),
      .co_hold_set       (co_hold_set),
      .co_hold_way       (co_hold_way),
      .co_tmo_valid      (co_tmo_valid),
      .co_tmo_set        (co_tmo_set),
      .co_tmo_way        (co_tmo_way),
      .hold_hit          (hold_hit),
      .arm_hit           (arm_hit),
      .tmo_hit           (tmo_hit),
      .tmo_any           (tmo_any),
      .tmo_chain         (tmo_chain),
      .end_pick_onehot   (end_pick_onehot),
      .hold_direct       (hold_direct),
      .done_load         (done_load),
      .done_pick_onehot  (done_pick_onehot),
      .tr_chain_end_valid(tr_chain_end_valid),
      .tr_chain_end_set  (tr_chain_end_set),
      .tr_chain_end_way  (tr_chain_end_way),
      .tr_hold_done_valid(tr_hold_done_valid),
      .tr_hold_done_set  (tr_hold_done_set),
      .tr_hold_done_way  (tr_hold_done_way)
  );

  // ISSUE AND LINK
  assign pick_set = ch_set_reg[pick_chain*SET_W+:SET_W];
  assign pick_way = ch_way_reg[pick_chain*WAY_W+:WAY_W];
  assign alloc_chain = i3_chain;
  assign link_tail = ch_tail_reg[i3_chain*ENTRY_W+:ENTRY_W];

  // The new entry heads its chain unless a queued entry is left after this cycle's issue.
  wire i3_issued = pick_valid && (pick_chain == i3_chain);
  wire i3_head_valid = !i3_start_reg && ch_head_valid_reg[i3_chain];

  assign alloc_is_head = alloc_valid && !(i3_issued ? !pick_is_tail : i3_head_valid);
  assign link_behind   = alloc_valid && !i3_start_reg && !alloc_is_head;

  // CHAIN UPDATE
  reg                  cur_valid;
  reg [     SET_W-1:0] cur_set;
  reg [     WAY_W-1:0] cur_way;
  reg                  cur_has_way;
  reg [      LS_W-1:0] cur_state;
  reg [    HOLD_W-1:0] cur_hold;
  reg [  BUDGET_W-1:0] cur_budget;
  reg                  cur_head_valid;
  reg [   COUNT_W-1:0] cur_live;
  reg [   COUNT_W-1:0] cur_queued;
  reg [   COUNT_W-1:0] queued_left;
  reg [    HOLD_W-1:0] hold_after;
  reg [  BUDGET_W-1:0] budget_after;
  reg [  2*HOLD_W-1:0] outcome_hold;
  reg [2*BUDGET_W-1:0] outcome_budget;
  reg [ 2*COUNT_W-1:0] outcome_queued;
  reg [           1:0] outcome_head;
  reg [           1:0] outcome_done;
  reg                  start_here;
  reg                  link_here;
  reg                  issue_here;
  reg                  acked_here;
  reg                  freed_here;
  reg                  retried_here;
  reg                  on_way;
  reg                  fill_match;
  reg                  lost_match;
  reg                  hold_match;
  reg                  arm_match;
  reg                  cur_ack;
  reg                  done_before;
  reg                  tmo_match;
  reg                  count_budget;
  reg                  done_set;
  reg                  head_after;

  always @(*) begin : chain_update
    integer c;
    integer issued;
    ch_valid_next = ch_valid_reg;
    ch_line_next = ch_line_reg;
    ch_set_next = ch_set_reg;
    ch_way_next = ch_way_reg;
    ch_has_way_next = ch_has_way_reg;
    ch_state_next = ch_state_reg;
    ch_hold_next = ch_hold_reg;
    ch_budget_next = ch_budget_reg;
    ch_head_valid_next = ch_head_valid_reg;
    ch_tail_next = ch_tail_reg;
    ch_live_next = ch_live_reg;
    ch_queued_next = ch_queued_reg;
    ch_done_req_next = ch_done_req_reg;
    ch_hold_ack_next = ch_hold_ack_reg;

    for (c = 0; c < N; c = c + 1) begin
      start_here = alloc_valid && i3_start_reg && (i3_chain == c[ENTRY_W-1:0]);
      link_here = alloc_valid && (i3_chain == c[ENTRY_W-1:0]);
      issue_here = pick_valid && (pick_chain == c[ENTRY_W-1:0]);
      acked_here = miss_ack && (miss_last_chain == c[ENTRY_W-1:0]);
      freed_here = rs_free_valid && (free_chain == c[ENTRY_W-1:0]);
      retried_here = tret_handshake && (tret_chain == c[ENTRY_W-1:0]);

      // current values, a chain started in I3 taking its lookup record
      cur_valid = ch_valid_reg[c] || start_here;
      cur_set = start_here ? ca_lk_set : ch_set_reg[c*SET_W+:SET_W];
      cur_way = start_here ? ca_lk_way : ch_way_reg[c*WAY_W+:WAY_W];
      cur_has_way = start_here ? i3_has_way : ch_has_way_reg[c];
      cur_state = start_here ? i3_state : ch_state_reg[c*LS_W+:LS_W];
      cur_hold = start_here ? i3_hold : ch_hold_reg[c*HOLD_W+:HOLD_W];
      cur_budget = start_here ? {BUDGET_W{1'b0}} : ch_budget_reg[c*BUDGET_W+:BUDGET_W];
      cur_head_valid = start_here ? 1'b0 : ch_head_valid_reg[c];
      cur_live = start_here ? {COUNT_W{1'b0}} : ch_live_reg[c*COUNT_W+:COUNT_W];
      cur_queued = start_here ? {COUNT_W{1'b0}} : ch_queued_reg[c*COUNT_W+:COUNT_W];
      cur_ack = start_here ? 1'b0 : ch_hold_ack_reg[c];
      done_before = !start_here && (ch_hold_reg[c*HOLD_W+:HOLD_W] == HOLD_DONE)
          && ch_hold_ack_reg[c];
      done_set = 1'b0;
      count_budget = 1'b0;

      on_way = cur_valid && cur_has_way;
      fill_match = on_way && ca_ev_valid[EV_FILL]
          && (ca_ev_set[EV_FILL*SET_W+:SET_W] == cur_set)
          && (ca_ev_way[EV_FILL*WAY_W+:WAY_W] == cur_way);
      lost_match = on_way && ca_ev_valid[EV_LOST]
          && (ca_ev_set[EV_LOST*SET_W+:SET_W] == cur_set)
          && (ca_ev_way[EV_LOST*WAY_W+:WAY_W] == cur_way);
      hold_match = hold_hit[c];
      arm_match = arm_hit[c];
      tmo_match = tmo_hit[c];

      if (start_here) begin
        ch_valid_next[c] = 1'b1;
        ch_line_next[c*LINE_W+:LINE_W] = i3_line_reg;
      end

      // cache events
      if (fill_match && (cur_state == LS_FILL)) begin
        cur_state = LS_READY;
        if (cur_hold == HOLD_PEND) begin
          count_budget = 1'b1;
        end
      end
      if (lost_match && ((cur_state == LS_READY) || (cur_state == LS_LOST))) begin
        cur_state  = LS_NEED;
        cur_hold   = HOLD_NONE;
        cur_budget = {BUDGET_W{1'b0}};
        cur_ack    = 1'b0;
        // A read-out before the end of I3 found no chain pin on the way of a new chain and
        // left it INV, so a new chain loses its way to any LOST.
        if (ca_ev_lost_yield || start_here) begin
          cur_has_way = 1'b0;
        end
      end

      // hold armed by the tag stage one cycle after the match
      // The budget counts the entries queued when the way turned HELD, so the op picked in
      // this cycle is charged to it below.
      if (arm_match && (cur_hold == HOLD_NONE)) begin
        if (cur_state == LS_FILL) begin
          cur_hold = HOLD_PEND;
        end else if (cur_state == LS_READY) begin
          count_budget = 1'b1;
        end else begin
          cur_hold = HOLD_DONE;
        end
      end
      if (count_budget) begin
        cur_budget = (cur_queued > COUNT_HOLD) ? BUDGET_MAX : cur_queued[BUDGET_W-1:0];
        cur_hold   = (cur_queued == {COUNT_W{1'b0}}) ? HOLD_DONE : HOLD_RUN;
      end

      // miss acknowledged
      if (acked_here) begin
        cur_state = LS_FILL;
        cur_set = ca_miss_set;
        cur_way = ca_miss_way;
        cur_has_way = 1'b1;
      end

      // hold acknowledged, entry linked
      if (hold_match) begin
        cur_ack = 1'b1;
      end
      if (link_here) begin
        ch_tail_next[c*ENTRY_W+:ENTRY_W] = alloc_entry;
      end

      // ISSUE OUTCOMES
      // The rest of the update is worked out both for a pick of this chain and for none,
      // and the pick selects one at the end, so the age pick stays off this logic.
      for (issued = 0; issued < 2; issued = issued + 1) begin
        hold_after   = cur_hold;
        budget_after = cur_budget;

        // issue of the head
        queued_left  = cur_queued - ((issued == 1) ? COUNT_ONE : {COUNT_W{1'b0}});
        head_after   = (issued == 1) ? !pick_is_tail : cur_head_valid;
        if ((issued == 1) && (hold_after == HOLD_RUN)) begin
          budget_after = budget_after - BUDGET_ONE;
          if (budget_after == {BUDGET_W{1'b0}}) begin
            hold_after = HOLD_DONE;
          end
        end

        // hold request from rfa_coh
        // A hold that was not armed is counted when it arrives.
        if (hold_match && (hold_after == HOLD_NONE)) begin
          if (cur_state == LS_FILL) begin
            hold_after = HOLD_PEND;
          end else if ((cur_state == LS_READY) && (queued_left != {COUNT_W{1'b0}})) begin
            hold_after   = HOLD_RUN;
            budget_after = (queued_left > COUNT_HOLD) ? BUDGET_MAX : queued_left[BUDGET_W-1:0];
          end else begin
            hold_after = HOLD_DONE;
          end
        end

        // link of the I2 allocation
        if (link_here) begin
          head_after  = 1'b1;
          queued_left = queued_left + COUNT_ONE;
        end

        // timeout answers every waiting entry RETRY
        if (tmo_match) begin
          head_after  = 1'b0;
          queued_left = {COUNT_W{1'b0}};
          if (hold_after == HOLD_RUN) begin
            hold_after   = HOLD_DONE;
            budget_after = {BUDGET_W{1'b0}};
          end
        end

        outcome_hold[issued*HOLD_W+:HOLD_W] = hold_after;
        outcome_budget[issued*BUDGET_W+:BUDGET_W] = budget_after;
        outcome_queued[issued*COUNT_W+:COUNT_W] = queued_left;
        outcome_head[issued] = head_after;

        // done goes back once the budget is spent and rfa_coh has sent its hold
        outcome_done[issued] = (hold_after == HOLD_DONE) && cur_ack && !done_before;
      end

      cur_hold = issue_here ? outcome_hold[HOLD_W+:HOLD_W] : outcome_hold[0+:HOLD_W];
      cur_budget = issue_here ? outcome_budget[BUDGET_W+:BUDGET_W] : outcome_budget[0+:BUDGET_W];
      queued_left = issue_here ? outcome_queued[COUNT_W+:COUNT_W] : outcome_queued[0+:COUNT_W];
      head_after = issue_here ? outcome_head[1] : outcome_head[0];
      done_set = issue_here ? outcome_done[1] : outcome_done[0];

      ch_set_next[c*SET_W+:SET_W] = cur_set;
      ch_way_next[c*WAY_W+:WAY_W] = cur_way;
      ch_has_way_next[c] = cur_has_way;
      ch_state_next[c*LS_W+:LS_W] = cur_state;
      ch_hold_next[c*HOLD_W+:HOLD_W] = cur_hold;
      ch_hold_ack_next[c] = cur_ack;
      ch_budget_next[c*BUDGET_W+:BUDGET_W] = cur_budget;
      ch_head_valid_next[c] = head_after;
      ch_queued_next[c*COUNT_W+:COUNT_W] = queued_left;
      ch_live_next[c*COUNT_W+:COUNT_W] = cur_live + (link_here ? COUNT_ONE : {COUNT_W{1'b0}})
          - (freed_here ? COUNT_ONE : {COUNT_W{1'b0}})
          - (retried_here ? COUNT_ONE : {COUNT_W{1'b0}});
      ch_done_req_next[c] = (ch_done_req_reg[c] && !(done_load && done_pick_onehot[c]))
          || (done_set && !hold_direct[c]);
      if (end_pick_onehot[c]) begin
        ch_valid_next[c] = 1'b0;
      end
    end
  end

  // SEQUENTIAL STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      ch_valid_reg <= {N{1'b0}};
      ch_has_way_reg <= {N{1'b0}};
      ch_state_reg <= {N * LS_W{1'b0}};
      ch_hold_reg <= {N * HOLD_W{1'b0}};
      ch_budget_reg <= {N * BUDGET_W{1'b0}};
      ch_head_valid_reg <= {N{1'b0}};
      ch_tail_reg <= {N * ENTRY_W{1'b0}};
      ch_live_reg <= {N * COUNT_W{1'b0}};
      ch_queued_reg <= {N * COUNT_W{1'b0}};
      ch_done_req_reg <= {N{1'b0}};
      ch_hold_ack_reg <= {N{1'b0}};
      ch_set_reg <= {N * SET_W{1'b0}};
      ch_way_reg <= {N * WAY_W{1'b0}};
    end else begin
      ch_valid_reg <= ch_valid_next;
      ch_has_way_reg <= ch_has_way_next;
      ch_state_reg <= ch_state_next;
      ch_hold_reg <= ch_hold_next;
      ch_budget_reg <= ch_budget_next;
      ch_head_valid_reg <= ch_head_valid_next;
      ch_tail_reg <= ch_tail_next;
      ch_live_reg <= ch_live_next;
      ch_queued_reg <= ch_queued_next;
      ch_done_req_reg <= ch_done_req_next;
      ch_hold_ack_reg <= ch_hold_ack_next;
      ch_set_reg <= ch_set_next;
      ch_way_reg <= ch_way_next;
    end
  end

  always @(posedge clk) begin
    ch_line_reg <= ch_line_next;
  end

endmodule
