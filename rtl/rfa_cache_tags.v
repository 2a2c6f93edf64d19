// Tag stage of the atomic line cache: tags, way states, pins and replacement.
module rfa_cache_tags (
    input wire clk,
    input wire rst_n,

    // REQUEST LOOKUP (I1)
    input  wire        lk_valid,
    input  wire [45:0] lk_line,
    input  wire        lk_alloc,
    output reg         ca_lk_hit,
    output wire [ 5:0] ca_lk_set,
    output reg  [ 1:0] ca_lk_way,
    output reg  [ 2:0] ca_lk_state,

    // CHAIN END
    input wire       tr_chain_end_valid,
    input wire [5:0] tr_chain_end_set,
    input wire [1:0] tr_chain_end_way,

    // SNOOP MATCH
    input  wire        co_snp_valid,
    input  wire [45:0] co_snp_line,
    output reg  [ 2:0] ca_snp_kind,
    output wire [ 5:0] ca_snp_set,
    output reg  [ 1:0] ca_snp_way,
    output reg         ca_snp_dirty,

    // MISS AND VICTIM
    input  wire        tr_miss_valid,
    input  wire [45:0] tr_miss_line,
    input  wire        co_mb_ok,
    output reg         ca_miss_ack,
    output wire [ 5:0] ca_miss_set,
    output reg  [ 1:0] ca_miss_way,
    output reg         ca_vic_valid,
    output reg         ca_vic_dirty,
    output wire [45:0] ca_vic_line,
    output wire [63:0] ca_set_usable,

    // SET PRESSURE AND QUARANTINE
    input  wire         tr_press_valid,
    input  wire [  5:0] tr_press_set,
    input  wire [  1:0] tr_press_way,
    output wire         ca_yld_valid,
    output wire [  5:0] ca_yld_set,
    output wire [  1:0] ca_yld_way,
    output wire [ 45:0] ca_yld_line,
    input  wire         co_yld_ready,
    input  wire [255:0] er_quarantine,
    output wire         ca_qrt_valid,
    output wire [  5:0] ca_qrt_set,
    output wire [  1:0] ca_qrt_way,

    // HOLD ARM, ONE CYCLE AFTER THE WAY TURNS HELD
    output reg [ 1:0] ca_hold_valid,  // [0] snoop match, [1] yield taken
    output reg [11:0] ca_hold_set,
    output reg [ 3:0] ca_hold_way,

    // PIPELINE UPDATES
    input wire       fill_done_valid,
    input wire [7:0] fill_done_index,
    input wire       fill_poison,            // a poisoned granule was written by a fill beat
    input wire [7:0] fill_poison_index,
    input wire       rdo_accept_valid,
    input wire [7:0] rdo_accept_index,
    input wire       rdo_read_valid,
    input wire [7:0] rdo_read_index,
    input wire [1:0] rdo_read_kind,
    input wire       write_valid,
    input wire [7:0] write_index,
    input wire       write_poison,
    input wire       write_dirty,
    input wire       write1_valid,           // second granule of a CAS128
    input wire [7:0] write1_index,
    input wire       write1_poison,
    input wire       scrub_pin_set,
    input wire [7:0] scrub_pin_set_index,
    input wire       scrub_pin_clear,
    input wire [7:0] scrub_pin_clear_index,
    input wire       scrub_poison,

    // WAY STATE TO THE PIPELINE
    output wire [767:0] way_state,
    output wire [255:0] way_pinned,
    output wire [255:0] way_rdo_due,
    output wire [255:0] way_dirty,
    output wire [255:0] way_victim_dirty,
    output wire [255:0] way_yield
);

  `include "rfa_defs.vh"

  // WAY STATES
  localparam [2:0] WS_INV = 3'd0;
  localparam [2:0] WS_PEND = 3'd1;
  localparam [2:0] WS_VALID = 3'd2;
  localparam [2:0] WS_HELD = 3'd3;
  localparam [2:0] WS_SNOOPED = 3'd4;
  localparam [2:0] WS_REACQ = 3'd5;

  // SNOOP MATCH KINDS
  localparam [2:0] SK_MISS = 3'd0;
  localparam [2:0] SK_IDLE = 3'd1;
  localparam [2:0] SK_CHAIN = 3'd2;
  localparam [2:0] SK_PEND = 3'd3;
  localparam [2:0] SK_GONE = 3'd4;

  // READ-OUT KINDS
  localparam [1:0] RK_VICTIM = 2'd0;
  localparam [1:0] RK_YIELD = 2'd2;

  localparam integer NUM_WAYS_ALL = RFA_NUM_SET * RFA_NUM_WAY;

  // TAG AND WAY STATE
  reg  [RFA_TAG_W-1:0] tag_reg                       [0:NUM_WAYS_ALL-1];
  reg  [        767:0] state_reg;
  reg  [        255:0] chain_pin_reg;
  reg  [        255:0] fill_pin_reg;
  reg  [        255:0] scrub_pin_reg;
  reg  [        255:0] dirty_reg;
  reg  [        255:0] victim_dirty_reg;
  reg  [        255:0] rdo_due_reg;
  reg  [        255:0] poison_reg;
  reg  [        255:0] yield_reg;
  reg  [        255:0] snp_wait_reg;
  reg  [        191:0] plru_reg;
  reg  [         63:0] usable_reg;

  reg  [        767:0] state_next;
  reg  [        255:0] chain_pin_next;
  reg  [        255:0] fill_pin_next;
  reg  [        255:0] scrub_pin_next;
  reg  [        255:0] dirty_next;
  reg  [        255:0] victim_dirty_next;
  reg  [        255:0] rdo_due_next;
  reg  [        255:0] poison_next;
  reg  [        255:0] yield_next;
  reg  [        255:0] snp_wait_next;
  reg  [        191:0] plru_next;

  // LINE FIELDS
  wire [          5:0] snp_set = co_snp_line[5:0];
  wire [RFA_TAG_W-1:0] snp_tag = co_snp_line[45:6];
  wire [          5:0] miss_set = tr_miss_line[5:0];
  wire [RFA_TAG_W-1:0] miss_tag = tr_miss_line[45:6];
  wire [          5:0] lk_set = lk_line[5:0];
  wire [RFA_TAG_W-1:0] lk_tag = lk_line[45:6];

  assign ca_lk_set   = lk_set;
  assign ca_snp_set  = snp_set;
  assign ca_miss_set = miss_set;

  // Victim pick writes the new tag in the same cycle, so the lookup behind it compares
  // against that tag.
  reg [7:0] victim_tag_index;
  reg       victim_tag_write;

  function automatic [2:0] st_of;
    input [767:0] vector;
    input [7:0] way_index;
    begin
      st_of = vector[way_index*3+:3];
    end
  endfunction

  function automatic pinned_of;
    input [767:0] states;
    input [255:0] chain;
    input [255:0] fill;
    input [255:0] scrub;
    input [7:0] way_index;
    begin
      pinned_of = chain[way_index] || fill[way_index] || scrub[way_index]
                  || (states[way_index*3+:3] == WS_SNOOPED);
    end
  endfunction

  // Allowed victim ways. INV and REACQ without a chain carry no line, so they go first.
  function automatic [3:0] empty_mask;
    input [767:0] states;
    input [5:0] set_index;
    integer fw;
    begin
      empty_mask = 4'd0;
      for (fw = 0; fw < 4; fw = fw + 1) begin
        empty_mask[fw] = (states[{set_index, fw[1:0]}*3+:3] == WS_INV)
                        || (states[{set_index, fw[1:0]}*3+:3] == WS_REACQ);
      end
    end
  endfunction

  function automatic [3:0] allowed_mask;
    input [767:0] states;
    input [255:0] chain;
    input [255:0] fill;
    input [255:0] scrub;
    input [255:0] quarantine;
    input [5:0] set_index;
    integer fw;
    reg [7:0] way_index;
    reg [2:0] way_st;
    begin
      allowed_mask = 4'd0;
      for (fw = 0; fw < 4; fw = fw + 1) begin
        way_index = {set_index, fw[1:0]};
        way_st = states[way_index*3+:3];
        allowed_mask[fw] = !pinned_of(states, chain, fill, scrub, way_index) && !quarantine[
            way_index] && ((way_st == WS_INV) || (way_st == WS_VALID) || (way_st == WS_REACQ));
      end
    end
  endfunction

  // Tree pseudo-LRU restricted to the allowed ways. Bit 0 points at the older pair, bits 1
  // and 2 at the older way of each pair.
  function automatic [1:0] plru_pick;
    input [2:0] tree;
    input [3:0] allowed;
    reg go_right;
    begin
      go_right = tree[0] ? (allowed[2] || allowed[3]) : !(allowed[0] || allowed[1]);
      if (go_right) begin
        plru_pick = tree[2] ? (allowed[3] ? 2'd3 : 2'd2) : (allowed[2] ? 2'd2 : 2'd3);
      end else begin
        plru_pick = tree[1] ? (allowed[1] ? 2'd1 : 2'd0) : (allowed[0] ? 2'd0 : 2'd1);
      end
    end
  endfunction

  function automatic [2:0] plru_touch;
    input [2:0] tree;
    input [1:0] way;
    begin
      plru_touch = tree;
      plru_touch[0] = !way[1];
      if (way[1]) begin
        plru_touch[2] = !way[0];
      end else begin
        plru_touch[1] = !way[0];
      end
    end
  endfunction

  function automatic [1:0] lowest;
    input [3:0] mask;
    begin
      lowest = mask[0] ? 2'd0 : mask[1] ? 2'd1 : (mask[2] || !mask[3]) ? 2'd2 : 2'd3;
    end
  endfunction

  // TAG STAGE
  reg     [3:0] snp_match;
  reg     [3:0] miss_own;
  reg     [3:0] miss_allowed;
  reg     [3:0] miss_empty;
  reg     [3:0] lk_match;
  reg     [1:0] pick_way;
  reg     [1:0] plru_way;
  reg     [1:0] own_way;
  reg     [1:0] empty_way;
  reg     [2:0] miss_touch;
  reg     [2:0] lk_touch;
  reg     [7:0] index;
  reg     [2:0] st;
  reg           yield_fire;
  reg           snp_arm;
  integer       w;

  always @(*) begin
    state_next        = state_reg;
    chain_pin_next    = chain_pin_reg;
    fill_pin_next     = fill_pin_reg;
    scrub_pin_next    = scrub_pin_reg;
    dirty_next        = dirty_reg;
    victim_dirty_next = victim_dirty_reg;
    rdo_due_next      = rdo_due_reg;
    poison_next       = poison_reg;
    yield_next        = yield_reg;
    snp_wait_next     = snp_wait_reg;
    plru_next         = plru_reg;

    // Background updates from the pipeline
    if (tr_chain_end_valid) begin
      chain_pin_next[{tr_chain_end_set, tr_chain_end_way}] = 1'b0;
    end
    // Only an atomic write with status OK makes the line dirty. A corrected rewrite or a
    // poison mark leaves the home node's copy the newest one.
    if (write_valid) begin
      dirty_next[write_index]  = dirty_next[write_index] || write_dirty;
      poison_next[write_index] = poison_next[write_index] || write_poison;
    end
    if (write1_valid) begin
      dirty_next[write1_index]  = dirty_next[write1_index] || write_dirty;
      poison_next[write1_index] = poison_next[write1_index] || write1_poison;
    end
    if (scrub_pin_set) begin
      scrub_pin_next[scrub_pin_set_index] = 1'b1;
    end
    if (scrub_pin_clear) begin
      scrub_pin_next[scrub_pin_clear_index] = 1'b0;
      if (scrub_poison) begin
        poison_next[scrub_pin_clear_index] = 1'b1;
      end
    end
    if (fill_poison) begin
      poison_next[fill_poison_index] = 1'b1;
    end
    if (rdo_accept_valid) begin
      st = state_next[rdo_accept_index*3+:3];
      if (st == WS_PEND) begin
        rdo_due_next[rdo_accept_index] = 1'b0;
      end else begin
        state_next[rdo_accept_index*3+:3] = WS_SNOOPED;
      end
    end
    if (rdo_read_valid && (rdo_read_kind != RK_VICTIM)) begin
      if (rdo_read_kind == RK_YIELD) begin
        state_next[rdo_read_index*3+:3] = WS_INV;
        chain_pin_next[rdo_read_index]  = 1'b0;
      end else begin
        state_next[rdo_read_index*3+:3] = chain_pin_next[rdo_read_index] ? WS_REACQ : WS_INV;
      end
      dirty_next[rdo_read_index] = 1'b0;
      yield_next[rdo_read_index] = 1'b0;
    end

    // Yield: a VALID way goes under the hold once rfa_coh takes the request
    yield_fire = ca_yld_valid && co_yld_ready;
    if (yield_fire) begin
      state_next[{ca_yld_set, ca_yld_way}*3+:3] = WS_HELD;
      yield_next[{ca_yld_set, ca_yld_way}] = 1'b1;
    end

    // 1. Fill completion
    // A snoop that matched the acquire keeps the filled line HELD, so that the way cannot
    // be picked as a victim after the hold budget runs out and before the read-out.
    if (fill_done_valid) begin
      state_next[fill_done_index*3+:3] = snp_wait_next[fill_done_index] ? WS_HELD : WS_VALID;
      fill_pin_next[fill_done_index]   = 1'b0;
      snp_wait_next[fill_done_index]   = 1'b0;
    end

    // 2. Snoop match
    for (w = 0; w < 4; w = w + 1) begin
      index = {snp_set, w[1:0]};
      snp_match[w] = (state_next[index*3+:3] != WS_INV) && (tag_reg[index] == snp_tag);
    end
    ca_snp_way   = lowest(snp_match);
    index        = {snp_set, ca_snp_way};
    st           = state_next[index*3+:3];
    ca_snp_dirty = dirty_next[index];
    ca_snp_kind  = SK_MISS;
    snp_arm      = 1'b0;
    if (snp_match != 4'd0) begin
      case (st)
        WS_PEND: ca_snp_kind = SK_PEND;
        WS_VALID, WS_HELD: begin
          if ((st == WS_VALID) && !chain_pin_next[index] && !scrub_pin_next[index]
              && !yield_next[index]) begin
            ca_snp_kind = SK_IDLE;
          end else begin
            ca_snp_kind = SK_CHAIN;
          end
        end
        default: ca_snp_kind = SK_GONE;
      endcase
    end
    // Only the match that makes the way HELD arms the tracker. A way that is HELD already
    // is under a yield, and rfa_coh answers that snoop from the yield's writeback slot.
    if (co_snp_valid) begin
      if (ca_snp_kind == SK_IDLE) begin
        state_next[index*3+:3] = WS_SNOOPED;
      end else if (ca_snp_kind == SK_CHAIN) begin
        snp_arm = (st == WS_VALID);
        state_next[index*3+:3] = WS_HELD;
      end else if (ca_snp_kind == SK_PEND) begin
        snp_arm = !snp_wait_next[index];
        snp_wait_next[index] = 1'b1;
      end
    end

    // 3. Victim pick, or the line's own REACQ way
    for (w = 0; w < 4; w = w + 1) begin
      index = {miss_set, w[1:0]};
      miss_own[w] = (state_next[index*3+:3] == WS_REACQ) && (tag_reg[index] == miss_tag);
    end
    miss_allowed = allowed_mask(state_next, chain_pin_next, fill_pin_next, scrub_pin_next,
                                er_quarantine, miss_set);
    miss_empty = miss_allowed & empty_mask(state_next, miss_set);
    // Functions are called outside the branches so that no call result is held.
    plru_way = plru_pick(plru_next[miss_set*3+:3], miss_allowed);
    own_way = lowest(miss_own);
    empty_way = lowest(miss_empty);
    if (miss_own != 4'd0) begin
      pick_way = own_way;
    end else if (miss_empty != 4'd0) begin
      pick_way = empty_way;
    end else begin
      pick_way = plru_way;
    end
    miss_touch       = plru_touch(plru_next[miss_set*3+:3], pick_way);
    ca_miss_way      = pick_way;
    index            = {miss_set, pick_way};
    ca_miss_ack      = tr_miss_valid && co_mb_ok && ((miss_own != 4'd0) || (miss_allowed != 4'd0));
    ca_vic_valid     = (miss_own == 4'd0) && (state_next[index*3+:3] == WS_VALID);
    ca_vic_dirty     = dirty_next[index];
    victim_tag_write = ca_miss_ack;
    victim_tag_index = index;
    if (ca_miss_ack) begin
      state_next[index*3+:3] = WS_PEND;
      fill_pin_next[index] = 1'b1;
      chain_pin_next[index] = 1'b1;
      rdo_due_next[index] = ca_vic_valid;
      victim_dirty_next[index] = ca_vic_valid && dirty_next[index];
      dirty_next[index] = 1'b0;
      poison_next[index] = 1'b0;
      yield_next[index] = 1'b0;
      plru_next[miss_set*3+:3] = miss_touch;
    end

    // 4. Request lookup, a hit pins the way in this cycle
    for (w = 0; w < 4; w = w + 1) begin
      index = {lk_set, w[1:0]};
      if (victim_tag_write && (victim_tag_index == index)) begin
        lk_match[w] = (lk_tag == miss_tag);
      end else begin
        lk_match[w] = (state_next[index*3+:3] != WS_INV) && (tag_reg[index] == lk_tag);
      end
    end
    ca_lk_hit   = lk_match != 4'd0;
    ca_lk_way   = lowest(lk_match);
    index       = {lk_set, ca_lk_way};
    ca_lk_state = ca_lk_hit ? state_next[index*3+:3] : WS_INV;
    lk_touch    = plru_touch(plru_next[lk_set*3+:3], ca_lk_way);
    if (lk_valid && lk_alloc && ca_lk_hit) begin
      chain_pin_next[index]  = 1'b1;
      plru_next[lk_set*3+:3] = lk_touch;
    end
  end

  // SET PRESSURE YIELD AND QUARANTINE
  // The tracker names the way of the set's oldest chain. One yield is open at a time, and
  // a set with a way under a snoop hold or read-out waits for it.
  wire    [7:0] press_index = {tr_press_set, tr_press_way};
  reg     [3:0] press_busy;
  reg           press_valid;
  integer       pw;
  always @(*) begin
    for (pw = 0; pw < 4; pw = pw + 1) begin
      press_busy[pw] = yield_reg[{tr_press_set, pw[1:0]}] ||
          (st_of(state_reg, {tr_press_set, pw[1:0]}) == WS_HELD) ||
          (st_of(state_reg, {tr_press_set, pw[1:0]}) == WS_SNOOPED);
    end
    press_valid = tr_press_valid && !usable_reg[tr_press_set] &&
        (st_of(state_reg, press_index) == WS_VALID) && chain_pin_reg[press_index] &&
        !fill_pin_reg[press_index] && !scrub_pin_reg[press_index] && (press_busy == 4'd0);
  end

  // Quarantine scan walks one way per cycle.
  reg     [7:0] qscan_reg;
  wire    [5:0] qscan_set = qscan_reg[7:2];
  reg     [2:0] qscan_usable;
  reg           qrt_request;
  reg           qrt_evict;
  integer       qw;
  always @(*) begin
    qscan_usable = 3'd0;
    for (qw = 0; qw < 4; qw = qw + 1) begin
      qscan_usable = qscan_usable + {2'd0, !er_quarantine[{qscan_set, qw[1:0]}]};
    end
    qrt_request = poison_reg[qscan_reg] && !er_quarantine[qscan_reg] &&
        (st_of(state_reg, qscan_reg) == WS_VALID) && !chain_pin_reg[qscan_reg] &&
        !scrub_pin_reg[qscan_reg] && (qscan_usable > 3'd1);
    qrt_evict = er_quarantine[qscan_reg] && (st_of(state_reg, qscan_reg) == WS_VALID) &&
        !chain_pin_reg[qscan_reg] && !scrub_pin_reg[qscan_reg] && !yield_reg[qscan_reg];
  end

  reg yield_valid_reg;
  reg yield_evict_reg;
  reg [5:0] yield_set_reg;
  reg [1:0] yield_way_reg;

  // A waiting yield is dropped when its way leaves VALID (a snoop made it HELD or
  // SNOOPED), takes a scrub pin, or loses the chain pin of a pressure yield.
  wire [7:0] yield_index = {yield_set_reg, yield_way_reg};
  wire yield_keep = (st_of(
      state_reg, yield_index
  ) == WS_VALID) && !fill_pin_reg[yield_index] && !scrub_pin_reg[yield_index] &&
      !yield_reg[yield_index] && (chain_pin_reg[yield_index] || yield_evict_reg);
  reg qrt_valid_reg;
  reg [7:0] qrt_index_reg;

  assign ca_yld_valid = yield_valid_reg && yield_keep;
  assign ca_yld_set   = yield_set_reg;
  assign ca_yld_way   = yield_way_reg;
  assign ca_yld_line  = {tag_reg[{yield_set_reg, yield_way_reg}], yield_set_reg};
  assign ca_qrt_valid = qrt_valid_reg;
  assign ca_qrt_set   = qrt_index_reg[7:2];
  assign ca_qrt_way   = qrt_index_reg[1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      yield_valid_reg <= 1'b0;
      yield_evict_reg <= 1'b0;
      yield_set_reg   <= 6'd0;
      yield_way_reg   <= 2'd0;
      qrt_valid_reg   <= 1'b0;
      qrt_index_reg   <= 8'd0;
      qscan_reg       <= 8'd0;
    end else begin
      qrt_valid_reg <= 1'b0;
      if (yield_valid_reg) begin
        if (co_yld_ready || !yield_keep) begin
          yield_valid_reg <= 1'b0;
        end
      end else if (press_valid) begin
        yield_valid_reg <= 1'b1;
        yield_evict_reg <= 1'b0;
        yield_set_reg   <= tr_press_set;
        yield_way_reg   <= tr_press_way;
      end else if (qrt_evict) begin
        yield_valid_reg <= 1'b1;
        yield_evict_reg <= 1'b1;
        yield_set_reg   <= qscan_set;
        yield_way_reg   <= qscan_reg[1:0];
      end

      // The scan holds on a way that waits for the yield port.
      if (qrt_request) begin
        qrt_valid_reg <= 1'b1;
        qrt_index_reg <= qscan_reg;
      end
      if (!(qrt_evict && (yield_valid_reg || press_valid))) begin
        qscan_reg <= qscan_reg + 8'd1;
      end
    end
  end

  // HOLD ARM
  always @(posedge clk) begin
    if (!rst_n) begin
      ca_hold_valid <= 2'd0;
    end else begin
      ca_hold_valid <= {yield_fire, co_snp_valid && snp_arm};
    end
  end

  always @(posedge clk) begin
    ca_hold_set <= {ca_yld_set, snp_set};
    ca_hold_way <= {ca_yld_way, ca_snp_way};
  end

  // STATE REGISTERS
  integer i;
  reg [63:0] usable_next;
  always @(*) begin
    for (i = 0; i < RFA_NUM_SET; i = i + 1) begin
      usable_next[i] = allowed_mask(state_next, chain_pin_next, fill_pin_next, scrub_pin_next,
                                    er_quarantine, i[5:0]) != 4'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= 768'd0;
      chain_pin_reg    <= 256'd0;
      fill_pin_reg     <= 256'd0;
      scrub_pin_reg    <= 256'd0;
      dirty_reg        <= 256'd0;
      victim_dirty_reg <= 256'd0;
      rdo_due_reg      <= 256'd0;
      poison_reg       <= 256'd0;
      yield_reg        <= 256'd0;
      snp_wait_reg     <= 256'd0;
      plru_reg         <= 192'd0;
      usable_reg       <= {64{1'b1}};
    end else begin
      state_reg        <= state_next;
      chain_pin_reg    <= chain_pin_next;
      fill_pin_reg     <= fill_pin_next;
      scrub_pin_reg    <= scrub_pin_next;
      dirty_reg        <= dirty_next;
      victim_dirty_reg <= victim_dirty_next;
      rdo_due_reg      <= rdo_due_next;
      poison_reg       <= poison_next;
      yield_reg        <= yield_next;
      snp_wait_reg     <= snp_wait_next;
      plru_reg         <= plru_next;
      usable_reg       <= usable_next;
    end
  end

  // Tags need no reset, since a tag is compared only in a way whose state is not INV.
  always @(posedge clk) begin
    if (victim_tag_write) begin
      tag_reg[victim_tag_index] <= miss_tag;
    end
  end

  // OUTPUTS
  genvar g;
  generate
    for (g = 0; g < NUM_WAYS_ALL; g = g + 1) begin : g_pin
      assign way_pinned[g] = chain_pin_reg[g] || fill_pin_reg[g] || scrub_pin_reg[g]
                             || (state_reg[g*3+:3] == WS_SNOOPED);
    end
  endgenerate

  assign way_state        = state_reg;
  assign way_rdo_due      = rdo_due_reg;
  assign way_dirty        = dirty_reg;
  assign way_victim_dirty = victim_dirty_reg;
  assign way_yield        = yield_reg;
  assign ca_set_usable    = usable_reg;
  assign ca_vic_line      = {tag_reg[{miss_set, ca_miss_way}], miss_set};

endmodule
