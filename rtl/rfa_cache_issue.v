// Bank-slot reservations, issue limits and the choice of fill, read-out or scrub.
`include "rfa_widths.vh"

module rfa_cache_issue #(
    parameter integer NUM_SET = `RFA_NUM_SET,
    parameter integer NUM_WAY = `RFA_NUM_WAY,
    parameter integer SET_W = $clog2(NUM_SET),
    parameter integer INDEX_W = $clog2(NUM_SET * NUM_WAY),
    parameter integer NUM_WAYS_ALL = NUM_SET * NUM_WAY,
    parameter integer STATE_W = 3,  // way state encoding
    parameter integer PSEUDO_KIND_W = 2,
    parameter integer SCRUB_INTERVAL_W = 16
) (
    input wire clk,
    input wire rst_n,

    // ISSUE REGISTER
    input wire                   is_valid,
    input wire [`RFA_BANK_W-1:0] is_bank,
    input wire [            1:0] is_skip_read,  // per granule of a CAS128
    input wire                   is_two,
    input wire                   is_fp,
    input wire                   xc_valid,      // an atomic completes
    input wire [   `RFA_TRK_W:0] rs_cq_free,

    // OLDEST READY HEAD HELD BACK BY THE BANKS
    input wire                     tr_claim_valid,
    input wire [`RFA_NUM_BANK-1:0] tr_claim_mask,
    input wire                     tr_claim_fp,

    // PSEUDO-OPERATION REQUESTS
    input wire               co_fill_valid,
    input wire [INDEX_W-1:0] fill_index,
    input wire               co_fill_beat,
    input wire               co_rdo_valid,
    input wire [INDEX_W-1:0] rdo_index,
    input wire               co_rdo_snoop,
    input wire               rdo_way_busy,    // an access to the read-out way is in flight
    input wire               scrub_way_busy,
    input wire               vic_alloc,       // rfa_coh takes a buffer with a victim now
    input wire [INDEX_W-1:0] vic_index,
    input wire               vic_way_busy,
    input wire               tr_miss_valid,
    input wire [  SET_W-1:0] tr_miss_set,

    // WAY STATE
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_WAYS_ALL*STATE_W-1:0] way_state,     // only PEND and VALID are told apart here
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [        NUM_WAYS_ALL-1:0] way_pinned,
    input wire [        NUM_WAYS_ALL-1:0] way_rdo_due,
    input wire [        NUM_WAYS_ALL-1:0] way_yield,
    input wire [        NUM_WAYS_ALL-1:0] er_quarantine,

    // CONFIGURATION
    input wire                        cfg_scrub_en,
    input wire [SCRUB_INTERVAL_W-1:0] cfg_scrub_interval,

    // LIMITS AND CHOICE
    output wire [`RFA_NUM_BANK-1:0] ca_rd_ok,
    output wire [`RFA_NUM_BANK-1:0] ca_wr_ok_int,
    output wire [`RFA_NUM_BANK-1:0] ca_wr_ok_fp,
    output wire                     ca_cmp_ok_int,
    output wire                     ca_cmp_ok_fp,
    output wire                     ca_fill_ready,
    output wire                     ca_rdo_ready,
    output wire [PSEUDO_KIND_W-1:0] sel_kind,
    output wire [      INDEX_W-1:0] scrub_ptr,
    output wire [     `RFA_TRK_W:0] inflight
);

  `include "rfa_defs.vh"

  // SIZES
  localparam integer NUM_BANK = RFA_NUM_BANK;
  localparam integer BANK_W = RFA_BANK_W;
  localparam integer COUNT_W = RFA_TRK_W + 1;
  localparam integer BEAT_BANKS = RFA_BEAT_W / RFA_GRAN_W;

  // BANK MASKS
  localparam [NUM_BANK-1:0] NO_BANK = {NUM_BANK{1'b0}};
  localparam [NUM_BANK-1:0] ALL_BANKS = {NUM_BANK{1'b1}};
  localparam [NUM_BANK-1:0] ONE_BANK = {{(NUM_BANK - 1) {1'b0}}, 1'b1};
  localparam [NUM_BANK-1:0] BEAT0_BANKS = {{(NUM_BANK - BEAT_BANKS) {1'b0}}, {BEAT_BANKS{1'b1}}};
  localparam [NUM_BANK-1:0] BEAT1_BANKS = {{BEAT_BANKS{1'b1}}, {(NUM_BANK - BEAT_BANKS) {1'b0}}};

  // WAY STATES
  localparam [STATE_W-1:0] WS_PEND = 3'd1;
  localparam [STATE_W-1:0] WS_VALID = 3'd2;

  // PSEUDO-OPERATIONS
  localparam [PSEUDO_KIND_W-1:0] PS_NONE = 2'd0;
  localparam [PSEUDO_KIND_W-1:0] PS_FILL = 2'd1;
  localparam [PSEUDO_KIND_W-1:0] PS_RDO = 2'd2;
  localparam [PSEUDO_KIND_W-1:0] PS_SCRUB = 2'd3;

  // RESERVATION WINDOW
  // Slot k is the cycle k after the current one. An atomic picked now reads in slot 2 and
  // writes in slot 7 (integer) or 9 (FADD), its result slot, in which it also holds the ALU
  // write register. A pseudo-operation taken now reads or fills in slot 3 and a scrub
  // rewrites in slot 6. One chosen now is taken in the next cycle.
  localparam integer SLOTS = 10;
  localparam integer K_RD = 2;
  localparam integer K_WR_INT = 7;
  localparam integer K_WR_FP = 9;
  localparam integer K_PS = 3;
  localparam integer K_SCRUB_WR = 6;
  localparam integer K_CLAIM = 10;  // first slot that no atomic picked so far can reach
  localparam integer RESV_W = SLOTS * NUM_BANK;

  // ATOMIC HOLD WINDOW
  localparam integer K_HOLD = 8;  // claim to the pick it is kept for
  localparam integer CLAIM_AFTER = 3;  // registered claims counted before the hold
  localparam integer HOLD_SLOTS = K_HOLD + K_WR_FP + 1;
  localparam integer HOLD_W = HOLD_SLOTS * NUM_BANK;
  localparam integer BLOCKED_W = $clog2(CLAIM_AFTER + 1);

  // SCRUB RESERVATION
  // A scrub due for SCRUB_WAIT cycles reserves its read and rewrite slots on every bank for
  // a choice SCRUB_LEAD cycles later. No pick made before the reservation reaches either
  // slot, except an FADD picked in the cycle before, which the reservation checks. When
  // that FADD holds the read slot, the reservation is made for a choice SCRUB_LEAD_FAR
  // cycles later instead, whose slots no earlier pick reaches.
  localparam integer SCRUB_WAIT = 2;
  localparam integer SCRUB_LEAD = 4;
  localparam integer SCRUB_LEAD_FAR = 6;
  localparam integer WAIT_W = 2;
  localparam integer OWED_W = 2;
  localparam integer LEAD_W = 3;
  localparam integer SCRUB_SLOTS = SCRUB_LEAD_FAR + K_SCRUB_WR + 1;
  localparam [SCRUB_SLOTS-1:0] SCRUB_PAIR = (1 << K_PS) | (1 << K_SCRUB_WR);
  localparam integer K_RESV_RD = SCRUB_LEAD + K_PS;  // next-cycle index of the reserved read
  localparam integer K_RESV_WR = SCRUB_LEAD + K_SCRUB_WR;
  localparam integer K_FAR_RD = SCRUB_LEAD_FAR + K_PS;
  localparam integer K_FAR_WR = SCRUB_LEAD_FAR + K_SCRUB_WR;

  wire [       BANK_W-1:0] is_bank1 = is_bank + {{(BANK_W - 1) {1'b0}}, 1'b1};

  // RESERVATION SHIFT REGISTER
  reg  [       RESV_W-1:0] resv_reg;  // bank slots taken
  reg  [       RESV_W-1:0] own_reg;  // slots held by a blocked fill or read-out
  reg  [        SLOTS-1:0] cmp_reg;  // result slots taken
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [       RESV_W-1:0] busy_now;  // slot 0 is kept so that the index is the distance
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [        SLOTS-1:0] cmp_now;
  reg  [       RESV_W-1:0] own_next;
  reg  [     NUM_BANK-1:0] is_rd_mask;
  reg  [     NUM_BANK-1:0] is_wr_mask;
  reg  [      COUNT_W-1:0] inflight_reg;  // atomics issued and not completed

  // PSEUDO-OPERATION CHOSEN IN THE CYCLE BEFORE
  // Its slots are reserved whether or not rfa_coh presents the request it was chosen for.
  reg  [PSEUDO_KIND_W-1:0] next_kind_reg;
  reg  [      INDEX_W-1:0] next_fill_index_reg;
  reg                      next_fill_beat_reg;
  reg  [      INDEX_W-1:0] next_rdo_index_reg;
  reg                      next_rdo_ahead_reg;  // victim read-out chosen before it was shown
  reg  [     NUM_BANK-1:0] next_mask;

  always @(*) begin
    is_rd_mask = NO_BANK;
    is_wr_mask = NO_BANK;
    if (is_valid) begin
      is_rd_mask = (is_skip_read[0] ? NO_BANK : (ONE_BANK << is_bank)) |
          ((is_two && !is_skip_read[1]) ? (ONE_BANK << is_bank1) : NO_BANK);
      is_wr_mask = (ONE_BANK << is_bank) | (is_two ? (ONE_BANK << is_bank1) : NO_BANK);
    end
    case (next_kind_reg)
      PS_FILL: next_mask = next_fill_beat_reg ? BEAT1_BANKS : BEAT0_BANKS;
      PS_RDO, PS_SCRUB: next_mask = ALL_BANKS;
      default: next_mask = NO_BANK;
    endcase

    busy_now = resv_reg;
    busy_now[(K_RD-1)*NUM_BANK+:NUM_BANK] = busy_now[(K_RD-1)*NUM_BANK+:NUM_BANK] | is_rd_mask;
    busy_now[(K_WR_INT-1)*NUM_BANK+:NUM_BANK] = busy_now[(K_WR_INT-1)*NUM_BANK+:NUM_BANK]
        | (is_fp ? NO_BANK : is_wr_mask);
    busy_now[(K_WR_FP-1)*NUM_BANK+:NUM_BANK] = busy_now[(K_WR_FP-1)*NUM_BANK+:NUM_BANK]
        | (is_fp ? is_wr_mask : NO_BANK);
    busy_now[K_PS*NUM_BANK+:NUM_BANK] = busy_now[K_PS*NUM_BANK+:NUM_BANK] | next_mask;
    if (next_kind_reg == PS_SCRUB) begin
      busy_now[K_SCRUB_WR*NUM_BANK+:NUM_BANK] = ALL_BANKS;
    end

    cmp_now = cmp_reg;
    cmp_now[K_WR_INT-1] = cmp_now[K_WR_INT-1] || (is_valid && !is_fp);
    cmp_now[K_WR_FP-1] = cmp_now[K_WR_FP-1] || (is_valid && is_fp);
  end

  // ATOMIC HOLD
  reg [HOLD_W-1:0] hold_reg;  // slots kept for the oldest blocked atomic
  /* verilator lint_off UNUSEDSIGNAL */
  reg [HOLD_SLOTS-1:0] hold_cmp_reg;  // slot 0 has passed
  /* verilator lint_on UNUSEDSIGNAL */
  wire hold_due = |hold_reg[K_RD*NUM_BANK+:NUM_BANK];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RESV_W-1:0] hold_now = hold_due ? {RESV_W{1'b0}} : hold_reg[RESV_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // SCRUB SLOTS RESERVED
  // A lead of one marks the cycle of the reserved choice. The reserved slots of a lead lie
  // at that lead plus the read and rewrite offsets of a choice, on every bank.
  reg [LEAD_W-1:0] scrub_lead_reg;
  wire scrub_forced = (scrub_lead_reg == {{(LEAD_W - 1) {1'b0}}, 1'b1});
  wire [     LEAD_W-1:0] lead_shift = (scrub_lead_reg == {LEAD_W{1'b0}}) ? {LEAD_W{1'b0}}
                                    : scrub_lead_reg - {{(LEAD_W - 1) {1'b0}}, 1'b1};
  wire [SCRUB_SLOTS-1:0] scrub_resv_now = (scrub_lead_reg == {LEAD_W{1'b0}}) ?
      {SCRUB_SLOTS{1'b0}} : (SCRUB_PAIR << scrub_lead_reg);
  wire [SCRUB_SLOTS-1:0] scrub_resv_shift = (lead_shift == {LEAD_W{1'b0}}) ?
      {SCRUB_SLOTS{1'b0}} : (SCRUB_PAIR << lead_shift);
  wire [SCRUB_SLOTS-1:0] scrub_resv_after;  // with a reservation made now
  reg [RESV_W-1:0] scrub_resv_banks;

  integer slot;
  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      scrub_resv_banks[slot*NUM_BANK+:NUM_BANK] = {NUM_BANK{scrub_resv_now[slot]}};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [RESV_W-1:0] kept = own_reg | hold_now | scrub_resv_banks;  // slots that a check reads
  /* verilator lint_on UNUSEDSIGNAL */

  // HOLD FOR THE OLDEST BLOCKED ATOMIC
  // The oldest ready head that the banks have kept back in four picks in a row gets its banks
  // held for a pick K_HOLD cycles later, beyond every slot already taken, and opened only in
  // that cycle. Without it a stream that forwards its reads takes its bank in every slot.
  // The claim is a tracker register, one cycle behind the pick, so the hold is made with the
  // fourth registered claim, in the cycle after the fourth pick, even if the head issues then.
  reg [BLOCKED_W-1:0] blocked_reg;
  reg [HOLD_W-1:0] hold_next;
  reg [HOLD_SLOTS-1:0] hold_cmp_next;
  reg hold_room_one_reg;  // completion-queue room for a hold, chosen like the pick's room
  reg hold_room_two_reg;
  wire [BLOCKED_W-1:0] blocked_next = !tr_claim_valid ? {BLOCKED_W{1'b0}}
      : (blocked_reg == CLAIM_AFTER[BLOCKED_W-1:0]) ? blocked_reg
      : blocked_reg + {{(BLOCKED_W - 1) {1'b0}}, 1'b1};

  // The held read can land on a reserved scrub slot, and waits a cycle then. The held writes
  // lie past every reserved slot. A hold also keeps a completion-queue entry for its pick,
  // so it is made only where one is left beside the pick of its own cycle, and waits for
  // rfa_resp to free one otherwise.
  wire hold_room = is_valid ? hold_room_two_reg : hold_room_one_reg;
  wire hold_claim = tr_claim_valid && (blocked_reg == CLAIM_AFTER[BLOCKED_W-1:0])
                    && (hold_due || (hold_reg == {HOLD_W{1'b0}}))
                    && !scrub_resv_shift[K_HOLD+K_RD-1] && hold_room;

  always @(*) begin
    hold_next = hold_due ? {HOLD_W{1'b0}} : {NO_BANK, hold_reg[HOLD_W-1:NUM_BANK]};
    hold_cmp_next = hold_due ? {HOLD_SLOTS{1'b0}} : {1'b0, hold_cmp_reg[HOLD_SLOTS-1:1]};
    if (hold_claim) begin
      hold_next[(K_HOLD+K_RD-1)*NUM_BANK+:NUM_BANK] = tr_claim_mask;
      if (tr_claim_fp) begin
        hold_next[(K_HOLD+K_WR_FP-1)*NUM_BANK+:NUM_BANK] = tr_claim_mask;
        hold_cmp_next[K_HOLD+K_WR_FP-1] = 1'b1;
      end else begin
        hold_next[(K_HOLD+K_WR_INT-1)*NUM_BANK+:NUM_BANK] = tr_claim_mask;
        hold_cmp_next[K_HOLD+K_WR_INT-1] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      blocked_reg  <= {BLOCKED_W{1'b0}};
      hold_reg     <= {HOLD_W{1'b0}};
      hold_cmp_reg <= {HOLD_SLOTS{1'b0}};
    end else begin
      blocked_reg  <= blocked_next;
      hold_reg     <= hold_next;
      hold_cmp_reg <= hold_cmp_next;
    end
  end

  // SLOTS AND HOLD OF THE NEXT CYCLE
  wire hold_due_after = |hold_next[K_RD*NUM_BANK+:NUM_BANK];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RESV_W-1:0] hold_after = hold_due_after ? {RESV_W{1'b0}} : hold_next[RESV_W-1:0];
  wire [RESV_W-1:0] kept_after = own_next | hold_after;
  wire [HOLD_SLOTS-1:0] hold_cmp_after = hold_due_after ? {HOLD_SLOTS{1'b0}} : hold_cmp_next;
  wire [SLOTS-1:0] cmp_after = {1'b0, cmp_now[SLOTS-1:1]};
  /* verilator lint_on UNUSEDSIGNAL */

  // TAKE OF THIS CYCLE
  // The choice of the cycle before is taken when rfa_coh presents the request it was made
  // for. A scrub is checked again, because a way can be pinned, become the victim
  // candidate or leave VALID in the cycle of its choice.
  reg [INDEX_W-1:0] scrub_ptr_reg;
  reg [OWED_W-1:0] scrub_owed_reg;  // intervals not yet served
  wire scrub_due = (scrub_owed_reg != {OWED_W{1'b0}});
  reg [SCRUB_INTERVAL_W-1:0] scrub_count_reg;
  // A scrub also stays off a set that a miss is waiting on, because the scrub pin would
  // hold the victim pick back.
  wire scrub_set_missing = tr_miss_valid && (tr_miss_set == scrub_ptr_reg[INDEX_W-1:INDEX_W-SET_W]);
  wire scrub_way_ok = (way_state[scrub_ptr_reg*STATE_W+:STATE_W] == WS_VALID)
                      && !way_pinned[scrub_ptr_reg] && !er_quarantine[scrub_ptr_reg]
                      && !way_yield[scrub_ptr_reg] && !scrub_set_missing;

  assign ca_fill_ready = (next_kind_reg == PS_FILL) && co_fill_valid
      && (fill_index == next_fill_index_reg) && (co_fill_beat == next_fill_beat_reg);
  assign ca_rdo_ready = (next_kind_reg == PS_RDO) && co_rdo_valid
      && (rdo_index == next_rdo_index_reg) && !(next_rdo_ahead_reg && co_rdo_snoop);
  // An integer atomic picked in the cycle of a scrub choice writes in the slot of the scrub
  // rewrite, because neither saw the other. The scrub gives way at its take and is chosen
  // again for the same way.
  wire scrub_pick_clash = (next_kind_reg == PS_SCRUB) && is_valid && !is_fp;
  wire scrub_take = (next_kind_reg == PS_SCRUB) && scrub_way_ok && !scrub_pick_clash;

  reg [PSEUDO_KIND_W-1:0] take_kind;
  reg [INDEX_W-1:0] take_index;
  always @(*) begin
    if (ca_fill_ready) begin
      take_kind  = PS_FILL;
      take_index = fill_index;
    end else if (ca_rdo_ready) begin
      take_kind  = PS_RDO;
      take_index = rdo_index;
    end else if (scrub_take) begin
      take_kind  = PS_SCRUB;
      take_index = scrub_ptr_reg;
    end else begin
      take_kind  = PS_NONE;
      take_index = scrub_ptr_reg;
    end
  end

  // CHOICE FOR THE NEXT CYCLE
  // Priority is fill, read-out, then scrub, except where a read-out goes first (below).
  // Atomics sit between read-outs and scrub because their slots were taken before this
  // choice. A request not taken now is shown again. After beat 0, beat 1 of the same way
  // is chosen before rfa_coh shows it, and so is the read-out of a victim whose buffer
  // rfa_coh takes now while its read-out register is empty. A request chosen ahead that
  // does not come leaves its slots unused.
  wire fill_again = co_fill_valid && !ca_fill_ready;
  wire fill_ahead = ca_fill_ready && !co_fill_beat;
  wire fill_next_beat = fill_again ? co_fill_beat : 1'b1;
  wire [NUM_BANK-1:0] fill_mask = fill_next_beat ? BEAT1_BANKS : BEAT0_BANKS;
  wire rdo_again = co_rdo_valid && !ca_rdo_ready;
  wire rdo_ahead = !co_rdo_valid && vic_alloc;
  wire [INDEX_W-1:0] rdo_next_index = rdo_again ? rdo_index : vic_index;
  wire rdo_next_busy = (rdo_again ? rdo_way_busy : vic_way_busy)
                       || ((take_kind != PS_NONE) && (take_index == rdo_next_index));

  wire [NUM_BANK-1:0] ps_slot = busy_now[(K_PS+1)*NUM_BANK+:NUM_BANK]
                              | hold_after[K_PS*NUM_BANK+:NUM_BANK];
  wire [NUM_BANK-1:0] scrub_slot = busy_now[(K_SCRUB_WR+1)*NUM_BANK+:NUM_BANK]
                                 | kept_after[K_SCRUB_WR*NUM_BANK+:NUM_BANK]
                                 | ps_slot | own_next[K_PS*NUM_BANK+:NUM_BANK];

  wire fill_ready_but_slot = (fill_again || fill_ahead) && !way_rdo_due[fill_index];
  wire rdo_state_pend = (way_state[rdo_next_index*STATE_W+:STATE_W] == WS_PEND);
  wire rdo_ready_but_slot = (rdo_again || rdo_ahead)
                            && (!rdo_state_pend || way_rdo_due[rdo_next_index]) && !rdo_next_busy;
  // A scrub is not chosen in the cycle of its own take, so that a take dropped for a pick
  // is chosen again for the interval it owes. While a reservation waits, the scrub is
  // chosen only in the reserved cycle, where it goes ahead of fills and read-outs.
  wire scrub_turn = scrub_due && (next_kind_reg != PS_SCRUB);
  wire scrub_candidate = scrub_way_ok && !scrub_way_busy
                         && !((take_kind != PS_NONE) && (take_index == scrub_ptr_reg));
  wire scrub_open = (scrub_lead_reg == {LEAD_W{1'b0}}) || scrub_forced;
  wire scrub_go = scrub_turn && scrub_open && scrub_candidate && (scrub_slot == NO_BANK);
  wire scrub_first = scrub_forced && scrub_turn && scrub_candidate;

  // A slot claimed for a read-out goes to a read-out, and to a fill only when none is ready
  reg own_rdo_reg;  // the pending claim was made for a read-out
  wire own_due = (own_reg[(K_PS+1)*NUM_BANK+:NUM_BANK] != NO_BANK);
  wire rdo_go = rdo_ready_but_slot && (ps_slot == NO_BANK) && !scrub_first;

  // A read-out goes ahead of a fill in the choice of its own claim, and the victim
  // read-out of a buffer taken now also outside the choice of any claim, because its
  // writeback slot turn limits the rate of distinct misses.
  wire rdo_over_fill = own_due ? own_rdo_reg : rdo_ahead;
  wire fill_go = fill_ready_but_slot && ((ps_slot & fill_mask) == NO_BANK) && !scrub_first
                 && !(rdo_go && rdo_over_fill);

  reg [PSEUDO_KIND_W-1:0] sel_kind_next;
  always @(*) begin
    if (fill_go) begin
      sel_kind_next = PS_FILL;
    end else if (rdo_go) begin
      sel_kind_next = PS_RDO;
    end else if (scrub_go) begin
      sel_kind_next = PS_SCRUB;
    end else begin
      sel_kind_next = PS_NONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      next_kind_reg <= PS_NONE;
    end else begin
      next_kind_reg <= sel_kind_next;
    end
  end

  always @(posedge clk) begin
    next_fill_index_reg <= fill_index;
    next_fill_beat_reg  <= fill_next_beat;
    next_rdo_index_reg  <= rdo_next_index;
    next_rdo_ahead_reg  <= !rdo_again;
  end

  // CLAIM OF A BLOCKED FILL OR READ-OUT
  // A fill or read-out that is shown and held back by the banks claims its banks ten cycles
  // ahead, past the FADD write of this cycle's pick, which is not seen yet. The choice six
  // cycles later, for the cycle after, uses the slot. The claim gives way to every hold,
  // the one made now included, so a hold is still free when it is made. When a fill and a
  // read-out both wait, the claims take turns, because fills alone can come for as long as
  // grants arrive.
  reg claim_rdo_last_reg;  // the last claim placed was for a read-out
  wire fill_claimable = fill_again && fill_ready_but_slot && !fill_go;
  wire rdo_claimable = rdo_again && rdo_ready_but_slot && !rdo_go;
  wire rdo_claims = rdo_claimable && (!fill_claimable || !claim_rdo_last_reg);
  reg [NUM_BANK-1:0] claim_mask;
  wire claim_placed = (claim_mask != NO_BANK);
  always @(*) begin
    claim_mask = NO_BANK;
    if (rdo_claims) begin
      claim_mask = ALL_BANKS;
    end else if (fill_claimable) begin
      claim_mask = fill_mask;
    end
    if ((own_reg != {RESV_W{1'b0}})
        || ((hold_next[(K_CLAIM-1)*NUM_BANK+:NUM_BANK] & claim_mask) != NO_BANK)
        || scrub_resv_shift[K_CLAIM-1]) begin
      claim_mask = NO_BANK;
    end
    own_next = {NO_BANK, own_reg[RESV_W-1:NUM_BANK]};
    own_next[(K_CLAIM-1)*NUM_BANK+:NUM_BANK] =
        own_next[(K_CLAIM-1)*NUM_BANK+:NUM_BANK] | claim_mask;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      resv_reg     <= {RESV_W{1'b0}};
      own_reg      <= {RESV_W{1'b0}};
      cmp_reg      <= {SLOTS{1'b0}};
      inflight_reg <= {COUNT_W{1'b0}};
    end else begin
      resv_reg <= {NO_BANK, busy_now[RESV_W-1:NUM_BANK]};
      own_reg <= own_next;
      cmp_reg <= {1'b0, cmp_now[SLOTS-1:1]};
      inflight_reg <= inflight_reg + {{(COUNT_W - 1) {1'b0}}, is_valid}
          - {{(COUNT_W - 1) {1'b0}}, xc_valid};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      own_rdo_reg        <= 1'b0;
      claim_rdo_last_reg <= 1'b0;
    end else if (claim_placed) begin
      own_rdo_reg        <= rdo_claims;
      claim_rdo_last_reg <= rdo_claims;
    end
  end

  // LIMITS FOR THE NEXT PICK
  // The pick of this cycle takes slots one below those the next pick reads, so the next
  // limits are built from this cycle's shifted slots, the choice and the hold alone.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [  RESV_W-1:0] busy_after;  // only the slots that a limit reads
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NUM_BANK-1:0] sel_mask;

  always @(*) begin
    case (sel_kind_next)
      PS_FILL: sel_mask = fill_mask;
      PS_RDO, PS_SCRUB: sel_mask = ALL_BANKS;
      default: sel_mask = NO_BANK;
    endcase
    busy_after = {NO_BANK, busy_now[RESV_W-1:NUM_BANK]};
    busy_after[K_PS*NUM_BANK+:NUM_BANK] = busy_after[K_PS*NUM_BANK+:NUM_BANK] | sel_mask;
    if (sel_kind_next == PS_SCRUB) begin
      busy_after[K_SCRUB_WR*NUM_BANK+:NUM_BANK] = ALL_BANKS;
    end
  end

  // COMPLETION-QUEUE ROOM
  // Room is kept for one and for two more atomics, and the pick of this cycle, seen as
  // is_valid in the next, chooses. A completion of this cycle leaves the in-flight count and
  // enters the queue, so the sum is compared as it stands now. An entry that rfa_resp frees
  // in this cycle is seen a cycle late, which only makes the check stricter.
  wire [COUNT_W:0] inflight_now = {1'b0, inflight_reg} + {{COUNT_W{1'b0}}, is_valid};
  wire [COUNT_W:0] inflight_more = inflight_now + {{COUNT_W{1'b0}}, 1'b1};
  wire [COUNT_W:0] inflight_most = inflight_now + {{(COUNT_W - 1) {1'b0}}, 2'd2};
  wire room_over_now = {1'b0, rs_cq_free} > inflight_now;
  wire room_over_more = {1'b0, rs_cq_free} > inflight_more;
  wire room_over_most = {1'b0, rs_cq_free} > inflight_most;

  // The next pick leaves one entry while a hold is pending past it or a full claim run waits
  // for its hold, so that the held pick finds its entry. The held pick sees that entry. A
  // hold made now comes from a full claim run, so the term needs no hold_claim and stays off
  // its path.
  wire hold_pending = !hold_due && (hold_cmp_reg[HOLD_SLOTS-1:1] != {(HOLD_SLOTS - 1) {1'b0}});
  wire claim_run_full = (blocked_next == CLAIM_AFTER[BLOCKED_W-1:0]);
  wire keep_entry = !hold_due_after && (hold_pending || claim_run_full);

  reg [NUM_BANK-1:0] rd_ok_reg;
  reg [NUM_BANK-1:0] wr_ok_int_reg;
  reg [NUM_BANK-1:0] wr_ok_fp_reg;
  reg cmp_slot_int_reg;
  reg cmp_slot_fp_reg;
  reg room_one_reg;
  reg room_two_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ok_reg         <= ALL_BANKS;
      wr_ok_int_reg     <= ALL_BANKS;
      wr_ok_fp_reg      <= ALL_BANKS;
      cmp_slot_int_reg  <= 1'b1;
      cmp_slot_fp_reg   <= 1'b1;
      room_one_reg      <= 1'b1;
      room_two_reg      <= 1'b1;
      hold_room_one_reg <= 1'b1;
      hold_room_two_reg <= 1'b1;
    end else begin
      rd_ok_reg <= ~(busy_after[K_RD*NUM_BANK+:NUM_BANK] | kept_after[K_RD*NUM_BANK+:NUM_BANK]
          | {NUM_BANK{scrub_resv_after[K_RD]}});
      wr_ok_int_reg <= ~(busy_after[K_WR_INT*NUM_BANK+:NUM_BANK]
          | kept_after[K_WR_INT*NUM_BANK+:NUM_BANK] | {NUM_BANK{scrub_resv_after[K_WR_INT]}});
      wr_ok_fp_reg <= ~(busy_after[K_WR_FP*NUM_BANK+:NUM_BANK]
          | kept_after[K_WR_FP*NUM_BANK+:NUM_BANK] | {NUM_BANK{scrub_resv_after[K_WR_FP]}});
      cmp_slot_int_reg <= !cmp_after[K_WR_INT] && !hold_cmp_after[K_WR_INT];
      cmp_slot_fp_reg <= !cmp_after[K_WR_FP] && !hold_cmp_after[K_WR_FP];
      room_one_reg <= keep_entry ? room_over_more : room_over_now;
      room_two_reg <= keep_entry ? room_over_most : room_over_more;
      hold_room_one_reg <= keep_entry ? room_over_now : room_over_more;
      hold_room_two_reg <= keep_entry ? room_over_more : room_over_most;
    end
  end

  wire cq_room = is_valid ? room_two_reg : room_one_reg;

  assign ca_rd_ok      = rd_ok_reg;
  assign ca_wr_ok_int  = wr_ok_int_reg;
  assign ca_wr_ok_fp   = wr_ok_fp_reg;
  assign ca_cmp_ok_int = cmp_slot_int_reg && cq_room;
  assign ca_cmp_ok_fp  = cmp_slot_fp_reg && cq_room;

  // SCRUB POINTER AND INTERVAL
  // The interval counter runs freely while the scrub is on, and each interval owes one
  // scrub, so a scrub that waits does not move the next one. A choice pays one interval
  // and a take that gives way to a pick owes it again. The count saturates at three
  // intervals. The pointer moves on when the scrub is taken or dropped, so the pseudo
  // pipeline takes the pointer it was chosen for.
  wire scrub_active = cfg_scrub_en && (cfg_scrub_interval != {SCRUB_INTERVAL_W{1'b0}});
  wire scrub_skip = scrub_turn && scrub_active && !scrub_candidate;
  wire scrub_tick = (scrub_count_reg <= {{(SCRUB_INTERVAL_W - 1) {1'b0}}, 1'b1});
  wire [OWED_W:0] owed_sum = {1'b0, scrub_owed_reg} + {{OWED_W{1'b0}}, scrub_tick}
      + {{OWED_W{1'b0}}, scrub_pick_clash} - {{OWED_W{1'b0}}, scrub_go || scrub_skip};
  wire [OWED_W-1:0] owed_next = owed_sum[OWED_W] ? {OWED_W{1'b1}} : owed_sum[OWED_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_ptr_reg <= {INDEX_W{1'b0}};
    end else if (((next_kind_reg == PS_SCRUB) && !scrub_pick_clash) || scrub_skip) begin
      scrub_ptr_reg <= scrub_ptr_reg + {{(INDEX_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_owed_reg  <= {OWED_W{1'b0}};
      scrub_count_reg <= {SCRUB_INTERVAL_W{1'b0}};
    end else if (!scrub_active) begin
      scrub_owed_reg  <= {OWED_W{1'b0}};
      scrub_count_reg <= cfg_scrub_interval;
    end else begin
      scrub_owed_reg <= owed_next;
      if (scrub_tick) begin
        scrub_count_reg <= cfg_scrub_interval;
      end else begin
        scrub_count_reg <= scrub_count_reg - {{(SCRUB_INTERVAL_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // SCRUB WAIT AND RESERVATION
  // The wait counts the cycles a scrub has been due, across a take that gave way. The
  // reservation is made only where the two slots are free of atomics, claims and holds,
  // at the near lead when it can be.
  reg [WAIT_W-1:0] scrub_wait_reg;
  wire scrub_late = scrub_turn && (scrub_wait_reg == SCRUB_WAIT[WAIT_W-1:0]);
  wire scrub_resv_free = ((busy_now[(K_RESV_RD+1)*NUM_BANK+:NUM_BANK]
                         | own_next[K_RESV_RD*NUM_BANK+:NUM_BANK]
                         | hold_next[K_RESV_RD*NUM_BANK+:NUM_BANK]
                         | hold_next[K_RESV_WR*NUM_BANK+:NUM_BANK]) == NO_BANK);
  wire scrub_far_free = ((own_next[K_FAR_RD*NUM_BANK+:NUM_BANK]
                        | hold_next[K_FAR_RD*NUM_BANK+:NUM_BANK]
                        | hold_next[K_FAR_WR*NUM_BANK+:NUM_BANK]) == NO_BANK);
  wire scrub_reserve = scrub_late && (scrub_lead_reg == {LEAD_W{1'b0}}) && scrub_candidate
                       && !scrub_go && (scrub_resv_free || scrub_far_free);
  wire [LEAD_W-1:0] lead_after = !scrub_reserve ? lead_shift
                               : scrub_resv_free ? SCRUB_LEAD[LEAD_W-1:0]
                               : SCRUB_LEAD_FAR[LEAD_W-1:0];
  assign scrub_resv_after = (lead_after == {LEAD_W{1'b0}}) ?
      {SCRUB_SLOTS{1'b0}} : (SCRUB_PAIR << lead_after);

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_wait_reg <= {WAIT_W{1'b0}};
      scrub_lead_reg <= {LEAD_W{1'b0}};
    end else begin
      if (!scrub_due && (next_kind_reg != PS_SCRUB)) begin
        scrub_wait_reg <= {WAIT_W{1'b0}};
      end else if (scrub_due && (scrub_wait_reg != SCRUB_WAIT[WAIT_W-1:0])) begin
        scrub_wait_reg <= scrub_wait_reg + {{(WAIT_W - 1) {1'b0}}, 1'b1};
      end
      scrub_lead_reg <= lead_after;
    end
  end

  assign sel_kind  = take_kind;
  assign scrub_ptr = scrub_ptr_reg;
  assign inflight  = inflight_reg;

endmodule
