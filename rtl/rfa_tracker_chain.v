// Per-line chain table of the tracker: line CAM, chain state and the chain-level outputs.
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

    // LINE LOOKUP (I1)
    input  wire                   lk_valid,
    input  wire [`RFA_LINE_W-1:0] lk_line,
    input  wire                   lk_alloc,
    input  wire                   ca_lk_hit,
    input  wire [ `RFA_SET_W-1:0] ca_lk_set,
    input  wire [ `RFA_WAY_W-1:0] ca_lk_way,
    input  wire [WAY_STATE_W-1:0] ca_lk_state,
    output wire                   chain_avail_any, // a chain slot is free for the next request

    // ALLOCATION (I2)
    input  wire               alloc_valid,
    input  wire [ENTRY_W-1:0] alloc_entry,
    output wire [ENTRY_W-1:0] alloc_chain,
    output wire               alloc_is_head,
    output wire [ENTRY_W-1:0] link_tail,      // tail the new entry links behind
    output wire               link_behind,    // while it is still queued

    // ISSUE
    input  wire                       pick_valid,
    input  wire [        ENTRY_W-1:0] pick_chain,
    input  wire                       pick_is_tail,
    output wire [     `RFA_SET_W-1:0] pick_set,
    output wire [     `RFA_WAY_W-1:0] pick_way,
    output reg  [      NUM_ENTRY-1:0] chain_issue_ok,
    output reg  [NUM_ENTRY*ASK_W-1:0] chain_ask,

    // MISS REQUEST
    input  wire                    miss_pick_valid,
    input  wire [     ENTRY_W-1:0] miss_pick_chain,
    output wire                    tr_miss_valid,
    output wire [ `RFA_LINE_W-1:0] tr_miss_line,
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
  localparam integer IW = ENTRY_W;
  localparam integer LW = RFA_LINE_W;
  localparam integer SW = RFA_SET_W;
  localparam integer WW = RFA_WAY_W;
  localparam integer CNT_W = $clog2(NUM_ENTRY + 1);

  // Tag states as the cache reports them
  localparam [WAY_STATE_W-1:0] TAG_INV = RFA_WS_INV;
  localparam [WAY_STATE_W-1:0] TAG_PEND = RFA_WS_PEND;
  localparam [WAY_STATE_W-1:0] TAG_VALID = RFA_WS_VALID;
  localparam [WAY_STATE_W-1:0] TAG_HELD = RFA_WS_HELD;
  localparam [WAY_STATE_W-1:0] TAG_SNOOPED = RFA_WS_SNOOPED;
  localparam [WAY_STATE_W-1:0] TAG_REACQ = RFA_WS_REACQ;

  // Cache event channels and hold sources
  localparam integer EV_FILL = 0;
  localparam integer EV_LOST = 1;
  localparam integer HOLD_SNOOP = 0;
  localparam integer HOLD_YIELD = 1;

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
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_HOLD = RFA_HOLD_OPS[CNT_W-1:0];

  // INDEX ENCODERS
  // A one-hot vector is encoded by OR, which is shallower than a priority chain. Two set
  // bits would give a mix of both indices, so it only gets vectors with at most one set.
  function [IW-1:0] encode;
    input [N-1:0] onehot;
    integer bit_index;
    begin
      encode = {IW{1'b0}};
      for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
        encode = encode | ({IW{onehot[bit_index]}} & bit_index[IW-1:0]);
      end
    end
  endfunction

  function [IW-1:0] lowest;
    input [N-1:0] vector;
    begin
      lowest = encode(vector & (~vector + {{(N - 1) {1'b0}}, 1'b1}));
    end
  endfunction

  // CHAIN STATE
  reg  [         N-1:0] ch_valid_reg;
  reg  [      N*LW-1:0] ch_line_reg;
  reg  [      N*SW-1:0] ch_set_reg;
  reg  [      N*WW-1:0] ch_way_reg;
  reg  [         N-1:0] ch_has_way_reg;
  reg  [    N*LS_W-1:0] ch_state_reg;
  reg  [  N*HOLD_W-1:0] ch_hold_reg;
  reg  [N*BUDGET_W-1:0] ch_budget_reg;
  reg  [         N-1:0] ch_head_valid_reg;
  reg  [      N*IW-1:0] ch_tail_reg;
  reg  [   N*CNT_W-1:0] ch_live_reg;
  reg  [   N*CNT_W-1:0] ch_queued_reg;
  reg  [         N-1:0] ch_done_req_reg;
  reg  [         N-1:0] ch_hold_ack_reg;  // rfa_coh has sent the hold, a done may go back

  reg  [         N-1:0] ch_valid_next;
  reg  [      N*LW-1:0] ch_line_next;
  reg  [      N*SW-1:0] ch_set_next;
  reg  [      N*WW-1:0] ch_way_next;
  reg  [         N-1:0] ch_has_way_next;
  reg  [    N*LS_W-1:0] ch_state_next;
  reg  [  N*HOLD_W-1:0] ch_hold_next;
  reg  [N*BUDGET_W-1:0] ch_budget_next;
  reg  [         N-1:0] ch_head_valid_next;
  reg  [      N*IW-1:0] ch_tail_next;
  reg  [   N*CNT_W-1:0] ch_live_next;
  reg  [   N*CNT_W-1:0] ch_queued_next;
  reg  [         N-1:0] ch_done_req_next;
  reg  [         N-1:0] ch_hold_ack_next;

  // I2 STAGE
  reg                   i2_start_reg;  // it starts a chain
  reg  [        IW-1:0] i2_chain_reg;
  reg  [        LW-1:0] i2_line_reg;
  reg  [        SW-1:0] i2_set_reg;
  reg  [        WW-1:0] i2_way_reg;
  reg                   i2_has_way_reg;
  reg  [      LS_W-1:0] i2_state_reg;
  reg  [    HOLD_W-1:0] i2_hold_reg;

  reg  [        IW-1:0] chain_pick_reg;  // chain slot for the next I1 request

  // OUTPUT REGISTERS
  reg                   miss_valid_reg;
  reg  [        IW-1:0] miss_chain_reg;
  reg  [        LW-1:0] miss_line_reg;

  reg                   end_valid_reg;
  reg  [        SW-1:0] end_set_reg;
  reg  [        WW-1:0] end_way_reg;

  reg                   done_valid_reg;
  reg  [        SW-1:0] done_set_reg;
  reg  [        WW-1:0] done_way_reg;

  reg                   press_wait_valid_reg;
  reg  [        SW-1:0] press_wait_set_reg;
  reg                   press_valid_reg;
  reg  [        SW-1:0] press_set_reg;
  reg  [        WW-1:0] press_way_reg;

  reg                   rdo_wait_reg;

  wire                  alloc = alloc_valid;

  // LINE CAM WITH THE I2 BYPASS
  reg  [         N-1:0] cam_hit;

  always @(*) begin : cam_compare
    integer c;
    for (c = 0; c < N; c = c + 1) begin
      cam_hit[c] = ch_valid_reg[c] && (ch_line_reg[c*LW+:LW] == lk_line);
    end
  end

  wire              bypass_hit = alloc && i2_start_reg && (i2_line_reg == lk_line);
  wire              lk_hit = (|cam_hit) || bypass_hit;
  wire [    IW-1:0] lk_chain = bypass_hit ? i2_chain_reg : encode(cam_hit);
  wire              i1_take = lk_valid && lk_alloc;
  wire [     N-1:0] i1_hold_chain = (i1_take && !bypass_hit) ? cam_hit : {N{1'b0}};

  // LOOKUP STATE FOR A NEW CHAIN
  // Events of the I1 cycle are applied here, and those of the I2 cycle in the chain update.
  reg  [  LS_W-1:0] lk_state;
  reg  [HOLD_W-1:0] lk_hold;
  reg               lk_has_way;

  always @(*) begin
    lk_has_way = ca_lk_hit && (ca_lk_state != TAG_INV);
    lk_hold = HOLD_NONE;
    lk_state = LS_NEED;
    if (ca_lk_hit) begin
      case (ca_lk_state)
        TAG_VALID: lk_state = LS_READY;
        TAG_PEND:  lk_state = LS_FILL;
        TAG_HELD, TAG_SNOOPED: begin
          lk_state = LS_LOST;
          lk_hold  = HOLD_DONE;
        end
        TAG_REACQ: lk_state = LS_NEED;
        default:   lk_state = LS_NEED;
      endcase
    end
    if (lk_has_way && ca_ev_valid[EV_FILL] && (ca_ev_set[EV_FILL*SW+:SW] == ca_lk_set)
        && (ca_ev_way[EV_FILL*WW+:WW] == ca_lk_way) && (lk_state == LS_FILL)) begin
      lk_state = LS_READY;
    end
    if (lk_has_way && ca_ev_valid[EV_LOST] && (ca_ev_set[EV_LOST*SW+:SW] == ca_lk_set)
        && (ca_ev_way[EV_LOST*WW+:WW] == ca_lk_way)
        && ((lk_state == LS_READY) || (lk_state == LS_LOST))) begin
      lk_state = LS_NEED;
      lk_hold  = HOLD_NONE;
      if (ca_ev_lost_yield) begin
        lk_has_way = 1'b0;
      end
    end
  end

  // CHAIN ELIGIBILITY
  // Asking for a line, waiting for a way and offering a yield exclude each other, so the
  // entries read them as one code.
  localparam [ASK_W-1:0] ASK_NONE = 2'd0;
  localparam [ASK_W-1:0] ASK_LINE = 2'd1;
  localparam [ASK_W-1:0] ASK_WAIT = 2'd2;
  localparam [ASK_W-1:0] ASK_YIELD = 2'd3;

  wire miss_ack = ca_miss_ack && miss_valid_reg;
  reg [N-1:0] chain_need_ok;
  reg [N-1:0] chain_wait;
  reg [N-1:0] chain_yield_ok;

  always @(*) begin : chain_eligibility
    integer c;
    for (c = 0; c < N; c = c + 1) begin
      chain_issue_ok[c] = ch_valid_reg[c] && (ch_state_reg[c*LS_W+:LS_W] == LS_READY)
          && ((ch_hold_reg[c*HOLD_W+:HOLD_W] == HOLD_NONE) || (ch_hold_reg[c*HOLD_W+:HOLD_W] == HOLD_RUN));
      chain_need_ok[c] = ch_valid_reg[c] && (ch_state_reg[c*LS_W+:LS_W] == LS_NEED)
          && ch_head_valid_reg[c] && (ca_set_usable[ch_set_reg[c*SW+:SW]] || ch_has_way_reg[c])
          && !(miss_ack && (miss_chain_reg == c[IW-1:0]));
      chain_wait[c] = ch_valid_reg[c] && (ch_state_reg[c*LS_W+:LS_W] == LS_NEED) && ch_head_valid_reg[c]
          && !ch_has_way_reg[c] && !ca_set_usable[ch_set_reg[c*SW+:SW]];
      chain_yield_ok[c] = press_wait_valid_reg && ch_valid_reg[c] && ch_has_way_reg[c]
          && ch_head_valid_reg[c] && (ch_state_reg[c*LS_W+:LS_W] == LS_READY)
          && (ch_hold_reg[c*HOLD_W+:HOLD_W] == HOLD_NONE) && (ch_set_reg[c*SW+:SW] == press_wait_set_reg);
      chain_ask[c*ASK_W+:ASK_W] = chain_need_ok[c] ? ASK_LINE : chain_wait[c] ? ASK_WAIT
          : chain_yield_ok[c] ? ASK_YIELD : ASK_NONE;
    end
  end

  // CHAINS WITHOUT A WAY ON THE READ-OUT SET
  reg rdo_wait_any;

  always @(*) begin : rdo_wait_match
    integer c;
    rdo_wait_any = 1'b0;
    for (c = 0; c < N; c = c + 1) begin
      rdo_wait_any = rdo_wait_any || (ch_valid_reg[c] && (ch_state_reg[c*LS_W+:LS_W] == LS_NEED)
          && ch_head_valid_reg[c] && !ch_has_way_reg[c] && (ch_set_reg[c*SW+:SW] == co_rdo_set));
    end
  end

  // ISSUE AND LINK
  assign pick_set = ch_set_reg[pick_chain*SW+:SW];
  assign pick_way = ch_way_reg[pick_chain*WW+:WW];
  assign alloc_chain = i2_chain_reg;
  assign link_tail = ch_tail_reg[i2_chain_reg*IW+:IW];

  // The new entry heads its chain unless a queued entry is left after this cycle's issue.
  wire i2_issued = pick_valid && (pick_chain == i2_chain_reg);
  wire i2_head_valid = !i2_start_reg && ch_head_valid_reg[i2_chain_reg];

  assign alloc_is_head = alloc && !(i2_issued ? !pick_is_tail : i2_head_valid);
  assign link_behind   = alloc && !i2_start_reg && !alloc_is_head;

  // The oldest head of a chain running on the waiting set is named for the yield.
  wire yield_pick_valid = yield_pick_any && !ca_set_usable[press_wait_set_reg];

  // CHAIN UPDATE
  reg cur_valid;
  reg [SW-1:0] cur_set;
  reg [WW-1:0] cur_way;
  reg cur_has_way;
  reg [LS_W-1:0] cur_state;
  reg [HOLD_W-1:0] cur_hold;
  reg [BUDGET_W-1:0] cur_budget;
  reg cur_head_valid;
  reg [CNT_W-1:0] cur_live;
  reg [CNT_W-1:0] cur_queued;
  reg [CNT_W-1:0] queued_left;
  reg [HOLD_W-1:0] hold_after;
  reg [BUDGET_W-1:0] budget_after;
  reg [2*HOLD_W-1:0] outcome_hold;
  reg [2*BUDGET_W-1:0] outcome_budget;
  reg [2*CNT_W-1:0] outcome_queued;
  reg [1:0] outcome_head;
  reg [1:0] outcome_done;
  reg start_here;
  reg link_here;
  reg issue_here;
  reg fill_match;
  reg lost_match;
  reg hold_match;
  reg arm_match;
  reg cur_ack;
  reg done_before;
  reg tmo_match;
  reg count_budget;
  reg done_set;
  reg head_after;

  reg [N-1:0] hold_hit;
  reg [N-1:0] arm_hit;
  reg [N-1:0] tmo_hit;
  reg [N-1:0] end_candidate;

  wire [N-1:0] end_pick_onehot = end_candidate & (~end_candidate + {{(N - 1) {1'b0}}, 1'b1});
  wire orphan_done = co_hold_valid && !(|hold_hit);
  wire done_load = !orphan_done && (|ch_done_req_reg);
  wire [N-1:0] done_pick_onehot = ch_done_req_reg & (~ch_done_req_reg + {{(N - 1) {1'b0}}, 1'b1});
  assign tmo_any   = |tmo_hit;
  assign tmo_chain = lowest(tmo_hit);

  // CHAIN MATCHES
  // Kept apart from the chain update because the release and done picks depend on them.
  reg          match_start;
  reg          match_valid;
  reg [SW-1:0] match_set;
  reg [WW-1:0] match_way;
  reg          match_has_way;

  always @(*) begin : chain_match
    integer c;
    hold_hit = {N{1'b0}};
    arm_hit = {N{1'b0}};
    tmo_hit = {N{1'b0}};
    end_candidate = {N{1'b0}};
    for (c = 0; c < N; c = c + 1) begin
      match_start = alloc && i2_start_reg && (i2_chain_reg == c[IW-1:0]);
      match_valid = ch_valid_reg[c] || match_start;
      match_set = match_start ? i2_set_reg : ch_set_reg[c*SW+:SW];
      match_way = match_start ? i2_way_reg : ch_way_reg[c*WW+:WW];
      match_has_way = match_start ? i2_has_way_reg : ch_has_way_reg[c];
      hold_hit[c] = match_valid && match_has_way && co_hold_valid && (co_hold_set == match_set)
          && (co_hold_way == match_way);
      arm_hit[c] = match_valid && match_has_way
          && ((ca_hold_valid[HOLD_SNOOP] && (ca_hold_set[HOLD_SNOOP*SW+:SW] == match_set)
          && (ca_hold_way[HOLD_SNOOP*WW+:WW] == match_way)) || (ca_hold_valid[HOLD_YIELD]
          && (ca_hold_set[HOLD_YIELD*SW+:SW] == match_set)
          && (ca_hold_way[HOLD_YIELD*WW+:WW] == match_way)));
      tmo_hit[c] = match_valid && match_has_way && co_tmo_valid && (co_tmo_set == match_set)
          && (co_tmo_way == match_way);

      // a chain with no entries left is released unless a request joins it now
      // A chain emptied by a miss timeout under a snoop hold is kept until its fill, so
      // resends link behind the hold and the snoop is answered after the fill.
      end_candidate[c] = ch_valid_reg[c] && (ch_live_reg[c*CNT_W+:CNT_W] == {CNT_W{1'b0}})
          && !ch_done_req_reg[c] && !(alloc && (i2_chain_reg == c[IW-1:0])) && !i1_hold_chain[c]
          && !hold_hit[c] && (ch_hold_reg[c*HOLD_W+:HOLD_W] != HOLD_PEND);
    end
  end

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
      start_here = alloc && i2_start_reg && (i2_chain_reg == c[IW-1:0]);
      link_here = alloc && (i2_chain_reg == c[IW-1:0]);
      issue_here = pick_valid && (pick_chain == c[IW-1:0]);

      // current values, a chain started in I2 taking its lookup result
      cur_valid = ch_valid_reg[c] || start_here;
      cur_set = start_here ? i2_set_reg : ch_set_reg[c*SW+:SW];
      cur_way = start_here ? i2_way_reg : ch_way_reg[c*WW+:WW];
      cur_has_way = start_here ? i2_has_way_reg : ch_has_way_reg[c];
      cur_state = start_here ? i2_state_reg : ch_state_reg[c*LS_W+:LS_W];
      cur_hold = start_here ? i2_hold_reg : ch_hold_reg[c*HOLD_W+:HOLD_W];
      cur_budget = start_here ? {BUDGET_W{1'b0}} : ch_budget_reg[c*BUDGET_W+:BUDGET_W];
      cur_head_valid = start_here ? 1'b0 : ch_head_valid_reg[c];
      cur_live = start_here ? {CNT_W{1'b0}} : ch_live_reg[c*CNT_W+:CNT_W];
      cur_queued = start_here ? {CNT_W{1'b0}} : ch_queued_reg[c*CNT_W+:CNT_W];
      cur_ack = start_here ? 1'b0 : ch_hold_ack_reg[c];
      done_before = !start_here && (ch_hold_reg[c*HOLD_W+:HOLD_W] == HOLD_DONE) && ch_hold_ack_reg[c];
      done_set = 1'b0;
      count_budget = 1'b0;

      fill_match = cur_valid && cur_has_way && ca_ev_valid[EV_FILL]
          && (ca_ev_set[EV_FILL*SW+:SW] == cur_set) && (ca_ev_way[EV_FILL*WW+:WW] == cur_way);
      lost_match = cur_valid && cur_has_way && ca_ev_valid[EV_LOST]
          && (ca_ev_set[EV_LOST*SW+:SW] == cur_set) && (ca_ev_way[EV_LOST*WW+:WW] == cur_way);
      hold_match = hold_hit[c];
      arm_match = arm_hit[c];
      tmo_match = tmo_hit[c];

      if (start_here) begin
        ch_valid_next[c] = 1'b1;
        ch_line_next[c*LW+:LW] = i2_line_reg;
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
        if (ca_ev_lost_yield) begin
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
        cur_budget = (cur_queued > CNT_HOLD) ? BUDGET_MAX : cur_queued[BUDGET_W-1:0];
        cur_hold   = (cur_queued == {CNT_W{1'b0}}) ? HOLD_DONE : HOLD_RUN;
      end

      // miss acknowledged
      if (miss_ack && (miss_chain_reg == c[IW-1:0])) begin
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
        ch_tail_next[c*IW+:IW] = alloc_entry;
      end

      // ISSUE OUTCOMES
      // The rest of the update is worked out both for a pick of this chain and for none,
      // and the pick selects one at the end, so the age pick stays off this logic.
      for (issued = 0; issued < 2; issued = issued + 1) begin
        hold_after   = cur_hold;
        budget_after = cur_budget;

        // issue of the head
        queued_left  = cur_queued - ((issued == 1) ? CNT_ONE : {CNT_W{1'b0}});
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
          end else if ((cur_state == LS_READY) && (queued_left != {CNT_W{1'b0}})) begin
            hold_after   = HOLD_RUN;
            budget_after = (queued_left > CNT_HOLD) ? BUDGET_MAX : queued_left[BUDGET_W-1:0];
          end else begin
            hold_after = HOLD_DONE;
          end
        end

        // link of the I2 allocation
        if (link_here) begin
          head_after  = 1'b1;
          queued_left = queued_left + CNT_ONE;
        end

        // timeout answers every waiting entry RETRY
        if (tmo_match) begin
          head_after  = 1'b0;
          queued_left = {CNT_W{1'b0}};
          if (hold_after == HOLD_RUN) begin
            hold_after   = HOLD_DONE;
            budget_after = {BUDGET_W{1'b0}};
          end
        end

        outcome_hold[issued*HOLD_W+:HOLD_W] = hold_after;
        outcome_budget[issued*BUDGET_W+:BUDGET_W] = budget_after;
        outcome_queued[issued*CNT_W+:CNT_W] = queued_left;
        outcome_head[issued] = head_after;

        // done goes back once the budget is spent and rfa_coh has sent its hold
        outcome_done[issued] = (hold_after == HOLD_DONE) && cur_ack && !done_before;
      end

      cur_hold = issue_here ? outcome_hold[HOLD_W+:HOLD_W] : outcome_hold[0+:HOLD_W];
      cur_budget = issue_here ? outcome_budget[BUDGET_W+:BUDGET_W] : outcome_budget[0+:BUDGET_W];
      queued_left = issue_here ? outcome_queued[CNT_W+:CNT_W] : outcome_queued[0+:CNT_W];
      head_after = issue_here ? outcome_head[1] : outcome_head[0];
      done_set = issue_here ? outcome_done[1] : outcome_done[0];

      ch_set_next[c*SW+:SW] = cur_set;
      ch_way_next[c*WW+:WW] = cur_way;
      ch_has_way_next[c] = cur_has_way;
      ch_state_next[c*LS_W+:LS_W] = cur_state;
      ch_hold_next[c*HOLD_W+:HOLD_W] = cur_hold;
      ch_hold_ack_next[c] = cur_ack;
      ch_budget_next[c*BUDGET_W+:BUDGET_W] = cur_budget;
      ch_head_valid_next[c] = head_after;
      ch_queued_next[c*CNT_W+:CNT_W] = queued_left;
      ch_live_next[c*CNT_W+:CNT_W] = cur_live + (link_here ? CNT_ONE : {CNT_W{1'b0}})
          - ((rs_free_valid && (free_chain == c[IW-1:0])) ? CNT_ONE : {CNT_W{1'b0}})
          - ((tret_handshake && (tret_chain == c[IW-1:0])) ? CNT_ONE : {CNT_W{1'b0}});
      ch_done_req_next[c] = (ch_done_req_reg[c] && !(done_load && done_pick_onehot[c])) || done_set;
      if (end_pick_onehot[c]) begin
        ch_valid_next[c] = 1'b0;
      end
    end
  end

  // END AND DONE FIELDS
  reg [SW-1:0] end_pick_set;
  reg [WW-1:0] end_pick_way;
  reg          end_keeps_way;
  reg [SW-1:0] done_pick_set;
  reg [WW-1:0] done_pick_way;

  always @(*) begin : end_done_fields
    integer c;
    end_pick_set  = {SW{1'b0}};
    end_pick_way  = {WW{1'b0}};
    end_keeps_way = 1'b0;
    done_pick_set = {SW{1'b0}};
    done_pick_way = {WW{1'b0}};
    for (c = 0; c < N; c = c + 1) begin
      end_pick_set = end_pick_set | ({SW{end_pick_onehot[c]}} & ch_set_reg[c*SW+:SW]);
      end_pick_way = end_pick_way | ({WW{end_pick_onehot[c]}} & ch_way_reg[c*WW+:WW]);
      end_keeps_way = end_keeps_way | (end_pick_onehot[c] & ch_has_way_reg[c] & ch_has_way_next[c]);
      done_pick_set = done_pick_set | ({SW{done_pick_onehot[c]}} & ch_set_reg[c*SW+:SW]);
      done_pick_way = done_pick_way | ({WW{done_pick_onehot[c]}} & ch_way_reg[c*WW+:WW]);
    end
  end

  // FREE CHAIN SLOT FOR THE NEXT REQUEST
  // The slots that are free without this cycle's chain end are encoded from registers,
  // and the end, which comes late from the hold and lookup matches, is merged last.
  wire [N-1:0] start_onehot = (alloc && i2_start_reg) ? ({{(N - 1) {1'b0}}, 1'b1} << i2_chain_reg) : {N{1'b0}};
  wire [N-1:0] taken_onehot = (i1_take && !lk_hit) ? ({{(N - 1) {1'b0}}, 1'b1} << chain_pick_reg) : {N{1'b0}};
  wire [N-1:0] free_before = ~ch_valid_reg & ~start_onehot;
  wire [N-1:0] free_left = free_before & ~({{(N - 1) {1'b0}}, 1'b1} << chain_pick_reg);
  wire [IW-1:0] free_before_low = lowest(free_before);
  wire [IW-1:0] free_left_low = lowest(free_left);
  wire i1_start = i1_take && !lk_hit;
  wire free_any = i1_start ? |free_left : |free_before;
  wire [IW-1:0] free_low = i1_start ? free_left_low : free_before_low;
  wire [IW-1:0] end_chain = encode(end_pick_onehot);
  wire end_free = |(end_pick_onehot & ~taken_onehot);
  wire [IW-1:0] chain_pick_next = (end_free && (!free_any || (end_chain < free_low))) ? end_chain : free_low;

  assign chain_avail_any = free_any || end_free;

  // SEQUENTIAL STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      ch_valid_reg <= {N{1'b0}};
      ch_has_way_reg <= {N{1'b0}};
      ch_state_reg <= {N * LS_W{1'b0}};
      ch_hold_reg <= {N * HOLD_W{1'b0}};
      ch_budget_reg <= {N * BUDGET_W{1'b0}};
      ch_head_valid_reg <= {N{1'b0}};
      ch_tail_reg <= {N * IW{1'b0}};
      ch_live_reg <= {N * CNT_W{1'b0}};
      ch_queued_reg <= {N * CNT_W{1'b0}};
      ch_done_req_reg <= {N{1'b0}};
      ch_hold_ack_reg <= {N{1'b0}};
      ch_set_reg <= {N * SW{1'b0}};
      ch_way_reg <= {N * WW{1'b0}};
      i2_start_reg <= 1'b0;
      i2_chain_reg <= {IW{1'b0}};
      i2_has_way_reg <= 1'b0;
      i2_state_reg <= LS_NEED;
      i2_hold_reg <= HOLD_NONE;
      chain_pick_reg <= {IW{1'b0}};
      miss_valid_reg <= 1'b0;
      end_valid_reg <= 1'b0;
      done_valid_reg <= 1'b0;
      press_wait_valid_reg <= 1'b0;
      press_valid_reg <= 1'b0;
      rdo_wait_reg <= 1'b0;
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
      i2_start_reg <= !lk_hit;
      i2_chain_reg <= lk_hit ? lk_chain : chain_pick_reg;
      i2_has_way_reg <= lk_has_way;
      i2_state_reg <= lk_state;
      i2_hold_reg <= lk_hold;
      chain_pick_reg <= chain_pick_next;
      miss_valid_reg <= miss_pick_valid;
      // no chain end for a way that a yield read-out took from the chain this cycle
      end_valid_reg <= end_keeps_way;
      press_wait_valid_reg <= wait_pick_valid;
      press_valid_reg <= press_wait_valid_reg && yield_pick_valid;
      rdo_wait_reg <= rdo_wait_any;
      done_valid_reg <= orphan_done || done_load;
    end
  end

  // PAYLOAD REGISTERS
  always @(posedge clk) begin
    ch_line_reg <= ch_line_next;
    i2_line_reg <= lk_line;
    i2_set_reg <= ca_lk_set;
    i2_way_reg <= ca_lk_way;

    press_wait_set_reg <= ch_set_reg[wait_pick_chain*SW+:SW];
    press_set_reg <= press_wait_set_reg;
    press_way_reg <= ch_way_reg[yield_pick_chain*WW+:WW];

    miss_chain_reg <= miss_pick_chain;
    miss_line_reg <= ch_line_reg[miss_pick_chain*LW+:LW];

    end_set_reg <= end_pick_set;
    end_way_reg <= end_pick_way;

    if (orphan_done) begin
      done_set_reg <= co_hold_set;
      done_way_reg <= co_hold_way;
    end else begin
      done_set_reg <= done_pick_set;
      done_way_reg <= done_pick_way;
    end
  end

  // OUTPUTS
  assign tr_miss_valid = miss_valid_reg;
  assign tr_miss_line = miss_line_reg;

  assign tr_press_valid = press_valid_reg;
  assign tr_press_set = press_set_reg;
  assign tr_press_way = press_way_reg;

  assign tr_rdo_wait = rdo_wait_reg;

  assign tr_chain_end_valid = end_valid_reg;
  assign tr_chain_end_set = end_set_reg;
  assign tr_chain_end_way = end_way_reg;

  assign tr_hold_done_valid = done_valid_reg;
  assign tr_hold_done_set = done_set_reg;
  assign tr_hold_done_way = done_way_reg;

endmodule
