// Tag stage of the atomic line cache: tags, way states, pins and replacement.
`include "rfa_widths.vh"

module rfa_cache_tags #(
    parameter integer NUM_SET = `RFA_NUM_SET,
    parameter integer NUM_WAY = `RFA_NUM_WAY,
    parameter integer SET_W = $clog2(NUM_SET),
    parameter integer WAY_W = $clog2(NUM_WAY),
    parameter integer INDEX_W = SET_W + WAY_W,
    parameter integer NUM_WAYS_ALL = NUM_SET * NUM_WAY,
    parameter integer STATE_W = 3,  // way state encoding
    parameter integer SNOOP_KIND_W = 3,
    parameter integer READ_KIND_W = 2
) (
    input wire clk,
    input wire rst_n,

    // REQUEST LOOKUP (I1)
    input  wire                   lk_valid,
    input  wire [`RFA_LINE_W-1:0] lk_line,
    input  wire                   lk_alloc,
    output reg                    ca_lk_hit,
    output wire [      SET_W-1:0] ca_lk_set,
    output reg  [      WAY_W-1:0] ca_lk_way,
    output reg  [    STATE_W-1:0] ca_lk_state,

    // CHAIN END
    input wire             tr_chain_end_valid,
    input wire [SET_W-1:0] tr_chain_end_set,
    input wire [WAY_W-1:0] tr_chain_end_way,

    // SNOOP MATCH
    input  wire                    co_snp_valid,
    input  wire [ `RFA_LINE_W-1:0] co_snp_line,
    output reg  [SNOOP_KIND_W-1:0] ca_snp_kind,
    output wire [       SET_W-1:0] ca_snp_set,
    output reg  [       WAY_W-1:0] ca_snp_way,

    // MISS AND VICTIM
    input  wire                   tr_miss_valid,
    input  wire [`RFA_LINE_W-1:0] tr_miss_line,
    input  wire                   co_mb_ok,
    output reg                    ca_miss_ack,
    output wire [      SET_W-1:0] ca_miss_set,
    output reg  [      WAY_W-1:0] ca_miss_way,
    output reg                    ca_vic_valid,
    output wire [`RFA_LINE_W-1:0] ca_vic_line,
    output wire [    NUM_SET-1:0] ca_set_usable,

    // SET PRESSURE AND QUARANTINE
    input  wire                    tr_press_valid,
    input  wire [       SET_W-1:0] tr_press_set,
    input  wire [       WAY_W-1:0] tr_press_way,
    output wire                    ca_yld_valid,
    output wire [       SET_W-1:0] ca_yld_set,
    output wire [       WAY_W-1:0] ca_yld_way,
    output wire [ `RFA_LINE_W-1:0] ca_yld_line,
    input  wire                    co_yld_ready,
    input  wire [NUM_WAYS_ALL-1:0] er_quarantine,
    output wire                    ca_qrt_valid,
    output wire [       SET_W-1:0] ca_qrt_set,
    output wire [       WAY_W-1:0] ca_qrt_way,

    // HOLD ARM, ONE CYCLE AFTER THE WAY TURNS HELD
    output reg [        1:0] ca_hold_valid,  // [0] snoop match, [1] yield taken
    output reg [2*SET_W-1:0] ca_hold_set,
    output reg [2*WAY_W-1:0] ca_hold_way,

    // PIPELINE UPDATES
    input wire fill_done_valid,
    input wire [INDEX_W-1:0] fill_done_index,
    input wire rdo_accept_valid,
    input wire [INDEX_W-1:0] rdo_accept_index,
    input wire rdo_read_valid,
    input wire [INDEX_W-1:0] rdo_read_index,
    input wire [READ_KIND_W-1:0] rdo_read_kind,
    input wire write_valid,
    input wire [INDEX_W-1:0] write_index,
    input wire write_poison,
    input wire write_dirty,
    input wire write1_valid,  // second granule of a CAS128
    input wire [INDEX_W-1:0] write1_index,
    input wire write1_poison,
    input wire scrub_pin_set,
    input wire [INDEX_W-1:0] scrub_pin_set_index,
    input wire scrub_pin_clear,
    input wire [INDEX_W-1:0] scrub_pin_clear_index,
    input wire scrub_poison,

    // WAY STATE TO THE PIPELINE
    output wire [NUM_WAYS_ALL*STATE_W-1:0] way_state,
    output wire [        NUM_WAYS_ALL-1:0] way_pinned,
    output wire [        NUM_WAYS_ALL-1:0] way_rdo_due,
    output wire [        NUM_WAYS_ALL-1:0] way_dirty,
    output wire [        NUM_WAYS_ALL-1:0] way_victim_dirty,
    output wire [        NUM_WAYS_ALL-1:0] way_yield
);

  `include "rfa_defs.vh"

  // SIZES
  localparam integer LINE_W = RFA_LINE_W;
  localparam integer TAG_W = LINE_W - SET_W;
  localparam integer PLRU_W = NUM_WAY - 1;  // tree bits of one set
  localparam integer LAST_WAY = NUM_WAY - 1;
  localparam integer NO_MATCH_WAY = NUM_WAY - 2;

  // WAY STATES
  localparam [STATE_W-1:0] WS_INV = 3'd0;
  localparam [STATE_W-1:0] WS_PEND = 3'd1;
  localparam [STATE_W-1:0] WS_VALID = 3'd2;
  localparam [STATE_W-1:0] WS_HELD = 3'd3;
  localparam [STATE_W-1:0] WS_SNOOPED = 3'd4;
  localparam [STATE_W-1:0] WS_REACQ = 3'd5;

  // SNOOP MATCH KINDS
  localparam [SNOOP_KIND_W-1:0] SK_MISS = 3'd0;
  localparam [SNOOP_KIND_W-1:0] SK_IDLE = 3'd1;
  localparam [SNOOP_KIND_W-1:0] SK_CHAIN = 3'd2;
  localparam [SNOOP_KIND_W-1:0] SK_PEND = 3'd3;
  localparam [SNOOP_KIND_W-1:0] SK_GONE = 3'd4;

  // READ-OUT KINDS
  localparam [READ_KIND_W-1:0] RK_VICTIM = 2'd0;
  localparam [READ_KIND_W-1:0] RK_YIELD = 2'd2;

  // HOLD ARM CHANNELS
  localparam integer HOLD_SNOOP = 0;
  localparam integer HOLD_YIELD = 1;

  // TAG AND WAY STATE
  reg [TAG_W-1:0] tag_reg[0:NUM_WAYS_ALL-1];
  reg [NUM_WAYS_ALL*STATE_W-1:0] state_reg;
  reg [NUM_WAYS_ALL-1:0] chain_pin_reg;
  reg [NUM_WAYS_ALL-1:0] fill_pin_reg;
  reg [NUM_WAYS_ALL-1:0] scrub_pin_reg;
  reg [NUM_WAYS_ALL-1:0] dirty_reg;
  reg [NUM_WAYS_ALL-1:0] victim_dirty_reg;
  reg [NUM_WAYS_ALL-1:0] rdo_due_reg;
  reg [NUM_WAYS_ALL-1:0] poison_reg;  // uncorrectable read, quarantine due
  reg [NUM_WAYS_ALL-1:0] yield_reg;
  reg [NUM_WAYS_ALL-1:0] snp_wait_reg;
  reg [NUM_SET*PLRU_W-1:0] plru_reg;
  reg [NUM_SET-1:0] usable_reg;

  reg [NUM_WAYS_ALL*STATE_W-1:0] state_next;
  reg [NUM_WAYS_ALL-1:0] chain_pin_next;
  reg [NUM_WAYS_ALL-1:0] fill_pin_next;
  reg [NUM_WAYS_ALL-1:0] scrub_pin_next;
  reg [NUM_WAYS_ALL-1:0] dirty_next;
  reg [NUM_WAYS_ALL-1:0] victim_dirty_next;
  reg [NUM_WAYS_ALL-1:0] rdo_due_next;
  reg [NUM_WAYS_ALL-1:0] poison_next;
  reg [NUM_WAYS_ALL-1:0] yield_next;
  reg [NUM_WAYS_ALL-1:0] snp_wait_next;
  reg [NUM_SET*PLRU_W-1:0] plru_next;

  // LINE FIELDS
  wire [SET_W-1:0] snp_set = co_snp_line[SET_W-1:0];
  wire [TAG_W-1:0] snp_tag = co_snp_line[LINE_W-1:SET_W];
  wire [SET_W-1:0] miss_set = tr_miss_line[SET_W-1:0];
  wire [TAG_W-1:0] miss_tag = tr_miss_line[LINE_W-1:SET_W];
  wire [SET_W-1:0] lk_set = lk_line[SET_W-1:0];
  wire [TAG_W-1:0] lk_tag = lk_line[LINE_W-1:SET_W];

  assign ca_lk_set   = lk_set;
  assign ca_snp_set  = snp_set;
  assign ca_miss_set = miss_set;

  // WAY RECORD
  // The fields of one way side by side, so that one function can step a way through the
  // updates of a cycle.
  localparam integer REC_STATE = 0;
  localparam integer REC_CHAIN = REC_STATE + STATE_W;
  localparam integer REC_FILL = REC_CHAIN + 1;
  localparam integer REC_SCRUB = REC_FILL + 1;
  localparam integer REC_DIRTY = REC_SCRUB + 1;
  localparam integer REC_VICTIM_DIRTY = REC_DIRTY + 1;
  localparam integer REC_RDO_DUE = REC_VICTIM_DIRTY + 1;
  localparam integer REC_POISON = REC_RDO_DUE + 1;
  localparam integer REC_YIELD = REC_POISON + 1;
  localparam integer REC_SNP_WAIT = REC_YIELD + 1;
  localparam integer REC_W = REC_SNP_WAIT + 1;

  // BACKGROUND UPDATE PORTS, IN PRIORITY ORDER
  localparam integer PORT_CHAIN_END = 0;
  localparam integer PORT_WRITE = 1;
  localparam integer PORT_WRITE1 = 2;
  localparam integer PORT_SCRUB_SET = 3;
  localparam integer PORT_SCRUB_CLEAR = 4;
  localparam integer PORT_RDO_ACCEPT = 5;
  localparam integer PORT_RDO_READ = 6;
  localparam integer PORT_YIELD = 7;
  localparam integer PORT_FILL = 8;
  localparam integer NUM_PORT = 9;

  // An empty mask gives way NUM_WAY-2, which no caller uses.
  function automatic [WAY_W-1:0] lowest;
    input [NUM_WAY-1:0] mask;
    integer fw;
    begin
      lowest = NO_MATCH_WAY[WAY_W-1:0];
      if (mask != {NUM_WAY{1'b0}}) begin
        lowest = LAST_WAY[WAY_W-1:0];
      end
      for (fw = NUM_WAY - 2; fw >= 0; fw = fw - 1) begin
        if (mask[fw]) begin
          lowest = fw[WAY_W-1:0];
        end
      end
    end
  endfunction

  // Tree pseudo-LRU restricted to the allowed ways. The tree is stored as a heap (node n
  // has children 2n+1 and 2n+2), and a set node points at the older half.
  function automatic [WAY_W-1:0] plru_pick;
    input [PLRU_W-1:0] tree;
    input [NUM_WAY-1:0] allowed;
    integer level;
    integer node;
    integer position;
    integer fw;
    reg left_any;
    reg right_any;
    reg go_right;
    begin
      node = 0;
      for (level = 0; level < WAY_W; level = level + 1) begin
        position  = node - ((1 << level) - 1);
        left_any  = 1'b0;
        right_any = 1'b0;
        for (fw = 0; fw < NUM_WAY; fw = fw + 1) begin
          if ((fw >> (WAY_W - level - 1)) == 2 * position) begin
            left_any = left_any || allowed[fw];
          end
          if ((fw >> (WAY_W - level - 1)) == 2 * position + 1) begin
            right_any = right_any || allowed[fw];
          end
        end
        go_right = tree[node] ? right_any : !left_any;
        node = 2 * node + (go_right ? 2 : 1);
      end
      plru_pick = node[WAY_W-1:0] - PLRU_W[WAY_W-1:0];
    end
  endfunction

  function automatic [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] tree;
    input [WAY_W-1:0] way;
    integer level;
    integer node;
    begin
      plru_touch = tree;
      node = 0;
      for (level = 0; level < WAY_W; level = level + 1) begin
        plru_touch[node] = !way[WAY_W-level-1];
        node = 2 * node + (way[WAY_W-level-1] ? 2 : 1);
      end
    end
  endfunction

  // Ports of the background group that name this way
  function automatic [NUM_PORT-1:0] port_hits;
    input [NUM_PORT-1:0] valid;
    input [NUM_PORT*INDEX_W-1:0] indices;
    input [INDEX_W-1:0] way_index;
    integer port;
    begin
      for (port = 0; port < NUM_PORT; port = port + 1) begin
        port_hits[port] = valid[port] && (indices[port*INDEX_W+:INDEX_W] == way_index);
      end
    end
  endfunction

  // Background updates from the pipeline, applied in port order
  function automatic [REC_W-1:0] background_next;
    input [REC_W-1:0] current;
    input [NUM_PORT-1:0] hits;
    input new_dirty;
    input new_poison;
    input new_poison1;
    input scrub_ue;
    input yield_kind;
    begin
      background_next = current;
      if (hits[PORT_CHAIN_END]) begin
        background_next[REC_CHAIN] = 1'b0;
      end
      // Only an atomic write with status OK makes the line dirty. A corrected rewrite or a
      // poison mark leaves the home node's copy the newest one.
      if (hits[PORT_WRITE]) begin
        background_next[REC_DIRTY]  = background_next[REC_DIRTY] || new_dirty;
        background_next[REC_POISON] = background_next[REC_POISON] || new_poison;
      end
      if (hits[PORT_WRITE1]) begin
        background_next[REC_DIRTY]  = background_next[REC_DIRTY] || new_dirty;
        background_next[REC_POISON] = background_next[REC_POISON] || new_poison1;
      end
      if (hits[PORT_SCRUB_SET]) begin
        background_next[REC_SCRUB] = 1'b1;
      end
      if (hits[PORT_SCRUB_CLEAR]) begin
        background_next[REC_SCRUB] = 1'b0;
        if (scrub_ue) begin
          background_next[REC_POISON] = 1'b1;
        end
      end
      if (hits[PORT_RDO_ACCEPT]) begin
        if (current[REC_STATE+:STATE_W] == WS_PEND) begin
          background_next[REC_RDO_DUE] = 1'b0;
        end else begin
          background_next[REC_STATE+:STATE_W] = WS_SNOOPED;
        end
      end
      if (hits[PORT_RDO_READ]) begin
        if (yield_kind) begin
          background_next[REC_STATE+:STATE_W] = WS_INV;
          background_next[REC_CHAIN] = 1'b0;
        end else begin
          background_next[REC_STATE+:STATE_W] = background_next[REC_CHAIN] ? WS_REACQ : WS_INV;
        end
        background_next[REC_DIRTY] = 1'b0;
        background_next[REC_YIELD] = 1'b0;
      end

      // A VALID way goes under the hold once rfa_coh takes the yield
      if (hits[PORT_YIELD]) begin
        background_next[REC_STATE+:STATE_W] = WS_HELD;
        background_next[REC_YIELD] = 1'b1;
      end

      // A snoop that matched the acquire keeps the filled line HELD, so that the way
      // cannot be picked as a victim after the hold budget runs out and before the read-out.
      if (hits[PORT_FILL]) begin
        background_next[REC_STATE+:STATE_W] = current[REC_SNP_WAIT] ? WS_HELD : WS_VALID;
        background_next[REC_FILL] = 1'b0;
        background_next[REC_SNP_WAIT] = 1'b0;
      end
    end
  endfunction

  function automatic [REC_W-1:0] snoop_next;
    input [REC_W-1:0] current;
    input state_write;
    input wait_write;
    input [STATE_W-1:0] new_state;
    begin
      snoop_next = current;
      if (state_write) begin
        snoop_next[REC_STATE+:STATE_W] = new_state;
      end
      if (wait_write) begin
        snoop_next[REC_SNP_WAIT] = 1'b1;
      end
    end
  endfunction

  function automatic [REC_W-1:0] victim_next;
    input [REC_W-1:0] current;
    input taken;
    input line_out;  // the old line leaves through a read-out
    begin
      victim_next = current;
      if (taken) begin
        victim_next[REC_STATE+:STATE_W] = WS_PEND;
        victim_next[REC_FILL] = 1'b1;
        victim_next[REC_CHAIN] = 1'b1;
        victim_next[REC_RDO_DUE] = line_out;
        victim_next[REC_VICTIM_DIRTY] = line_out && current[REC_DIRTY];
        victim_next[REC_DIRTY] = 1'b0;
        victim_next[REC_POISON] = 1'b0;
        victim_next[REC_YIELD] = 1'b0;
      end
    end
  endfunction

  function automatic pinned_of;
    input [REC_W-1:0] current;
    begin
      pinned_of = current[REC_CHAIN] || current[REC_FILL] || current[REC_SCRUB]
                  || (current[REC_STATE+:STATE_W] == WS_SNOOPED);
    end
  endfunction

  // Victim candidates. INV and REACQ without a chain carry no line, so they go first.
  function automatic allowed_of;
    input [REC_W-1:0] current;
    input quarantined;
    reg [STATE_W-1:0] way_st;
    begin
      way_st = current[REC_STATE+:STATE_W];
      allowed_of = !pinned_of(current) && !quarantined &&
          ((way_st == WS_INV) || (way_st == WS_VALID) || (way_st == WS_REACQ));
    end
  endfunction

  function automatic empty_of;
    input [STATE_W-1:0] way_st;
    begin
      empty_of = (way_st == WS_INV) || (way_st == WS_REACQ);
    end
  endfunction

  // REGISTERED WAY RECORDS
  wire [NUM_WAYS_ALL*REC_W-1:0] rec_reg;

  genvar g;
  generate
    for (g = 0; g < NUM_WAYS_ALL; g = g + 1) begin : g_rec
      assign rec_reg[g*REC_W+:REC_W] = {
        snp_wait_reg[g],
        yield_reg[g],
        poison_reg[g],
        rdo_due_reg[g],
        victim_dirty_reg[g],
        dirty_reg[g],
        scrub_pin_reg[g],
        fill_pin_reg[g],
        chain_pin_reg[g],
        state_reg[g*STATE_W+:STATE_W]
      };
    end
  endgenerate

  // BACKGROUND PORTS
  wire yield_fire = ca_yld_valid && co_yld_ready;
  wire [INDEX_W-1:0] yield_index;
  wire read_yield = (rdo_read_kind == RK_YIELD);
  wire [NUM_WAYS_ALL-1:0] qrt_pending;

  // The tracker hears that the old chain lost a yielded way only from the LOST event a
  // cycle after the read-out. Withhold the way from the victim pick in the read-out cycle,
  // so that no two chains name it at once.
  wire yield_read_now = rdo_read_valid && read_yield;

  // The old chain of a yielded way hears of the read-out only through the LOST event one
  // cycle later, and its chain end can arrive in that cycle. A miss may hold the way again
  // by then, so that chain end is dropped.
  reg yield_read_reg;
  reg [INDEX_W-1:0] yield_read_index_reg;
  wire chain_end_stale = yield_read_reg
                         && ({tr_chain_end_set, tr_chain_end_way} == yield_read_index_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      yield_read_reg <= 1'b0;
    end else begin
      yield_read_reg <= yield_read_now;
    end
  end

  always @(posedge clk) begin
    yield_read_index_reg <= rdo_read_index;
  end

  wire [NUM_PORT-1:0] port_valid = {
    fill_done_valid,
    yield_fire,
    rdo_read_valid && (rdo_read_kind != RK_VICTIM),
    rdo_accept_valid,
    scrub_pin_clear,
    scrub_pin_set,
    write1_valid,
    write_valid,
    tr_chain_end_valid && !chain_end_stale
  };
  wire [NUM_PORT*INDEX_W-1:0] port_index = {
    fill_done_index,
    yield_index,
    rdo_read_index,
    rdo_accept_index,
    scrub_pin_clear_index,
    scrub_pin_set_index,
    write1_index,
    write_index,
    tr_chain_end_set,
    tr_chain_end_way
  };

  // TAG STAGE
  // The snoop match, the victim pick and the lookup each read the four ways of their own
  // set from the registers and bring them forward through the updates of this cycle that
  // come before them. Every way then takes all updates through its own index decode.
  reg [NUM_WAY*REC_W-1:0] snp_recs;  // after the background updates
  reg [NUM_WAY*REC_W-1:0] miss_recs;  // and the snoop match
  reg [NUM_WAY*REC_W-1:0] lk_recs;  // and the victim pick
  reg [NUM_WAY*TAG_W-1:0] miss_tags;
  reg [NUM_WAY-1:0] snp_match;
  reg [NUM_WAY-1:0] miss_own;
  reg [NUM_WAY-1:0] miss_allowed;
  reg [NUM_WAY-1:0] miss_empty;
  reg [NUM_WAY-1:0] lk_match;
  reg [WAY_W-1:0] pick_way;
  reg [WAY_W-1:0] plru_way;
  reg [WAY_W-1:0] own_way;
  reg [WAY_W-1:0] empty_way;
  reg [PLRU_W-1:0] miss_tree;
  reg [PLRU_W-1:0] miss_touch;
  reg [PLRU_W-1:0] lk_tree;
  reg [PLRU_W-1:0] lk_touch;
  reg [INDEX_W-1:0] index;
  reg [INDEX_W-1:0] snp_index;
  reg [INDEX_W-1:0] victim_index;
  reg [INDEX_W-1:0] lk_index;
  reg [REC_W-1:0] set_rec;
  reg [STATE_W-1:0] st;
  reg [STATE_W-1:0] snp_state;
  reg snp_state_write;
  reg snp_wait_write;
  reg victim_write;
  reg lk_pin;
  reg snp_arm;
  integer w;

  always @(*) begin
    // Snoop match
    for (w = 0; w < NUM_WAY; w = w + 1) begin
      index = {snp_set, w[WAY_W-1:0]};
      set_rec = background_next(
        rec_reg[index*REC_W+:REC_W],
        port_hits(
          port_valid, port_index, index
        ),
        write_dirty,
        write_poison,
        write1_poison,
        scrub_poison,
        read_yield
      );
      snp_recs[w*REC_W+:REC_W] = set_rec;
      snp_match[w] = (set_rec[REC_STATE+:STATE_W] != WS_INV) && (tag_reg[index] == snp_tag);
    end
    ca_snp_way = lowest(snp_match);
    snp_index = {snp_set, ca_snp_way};
    set_rec = snp_recs[ca_snp_way*REC_W+:REC_W];
    st = set_rec[REC_STATE+:STATE_W];
    ca_snp_kind = SK_MISS;
    if (snp_match != {NUM_WAY{1'b0}}) begin
      case (st)
        WS_PEND: ca_snp_kind = SK_PEND;
        WS_VALID, WS_HELD: begin
          if ((st == WS_VALID) && !set_rec[REC_CHAIN] && !set_rec[REC_SCRUB] && !set_rec[REC_YIELD]) begin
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
    snp_arm = 1'b0;
    snp_state = WS_HELD;
    snp_state_write = 1'b0;
    snp_wait_write = 1'b0;
    if (co_snp_valid) begin
      if (ca_snp_kind == SK_IDLE) begin
        snp_state = WS_SNOOPED;
        snp_state_write = 1'b1;
      end else if (ca_snp_kind == SK_CHAIN) begin
        snp_arm = (st == WS_VALID);
        snp_state_write = 1'b1;
      end else if (ca_snp_kind == SK_PEND) begin
        snp_arm = !set_rec[REC_SNP_WAIT];
        snp_wait_write = 1'b1;
      end
    end

    // Victim pick, or the line's own REACQ way
    for (w = 0; w < NUM_WAY; w = w + 1) begin
      index = {miss_set, w[WAY_W-1:0]};
      set_rec = background_next(
        rec_reg[index*REC_W+:REC_W],
        port_hits(
          port_valid, port_index, index
        ),
        write_dirty,
        write_poison,
        write1_poison,
        scrub_poison,
        read_yield
      );
      set_rec = snoop_next(
        set_rec,
        snp_state_write && (snp_index == index),
        snp_wait_write && (snp_index == index),
        snp_state
      );
      miss_recs[w*REC_W+:REC_W] = set_rec;
      miss_tags[w*TAG_W+:TAG_W] = tag_reg[index];
      miss_own[w] = (set_rec[REC_STATE+:STATE_W] == WS_REACQ) && (tag_reg[index] == miss_tag);
      miss_allowed[w] = allowed_of(set_rec, er_quarantine[index] || qrt_pending[index]) &&
          !(yield_read_now && (rdo_read_index == index));
      miss_empty[w] = miss_allowed[w] && empty_of(set_rec[REC_STATE+:STATE_W]);
    end
    miss_tree = plru_reg[miss_set*PLRU_W+:PLRU_W];
    // Functions are called outside the branches so that no call result is held.
    plru_way  = plru_pick(miss_tree, miss_allowed);
    own_way   = lowest(miss_own);
    empty_way = lowest(miss_empty);
    if (miss_own != {NUM_WAY{1'b0}}) begin
      pick_way = own_way;
    end else if (miss_empty != {NUM_WAY{1'b0}}) begin
      pick_way = empty_way;
    end else begin
      pick_way = plru_way;
    end
    miss_touch = plru_touch(miss_tree, pick_way);
    ca_miss_way = pick_way;
    victim_index = {miss_set, pick_way};
    ca_miss_ack = tr_miss_valid && co_mb_ok
        && ((miss_own != {NUM_WAY{1'b0}}) || (miss_allowed != {NUM_WAY{1'b0}}));
    set_rec = miss_recs[pick_way*REC_W+:REC_W];
    ca_vic_valid = (miss_own == {NUM_WAY{1'b0}}) && (set_rec[REC_STATE+:STATE_W] == WS_VALID);
    victim_write = ca_miss_ack;

    // Request lookup, a hit pins the way in this cycle. The victim pick writes its new
    // tag in the same cycle, so the lookup compares against that tag.
    for (w = 0; w < NUM_WAY; w = w + 1) begin
      index = {lk_set, w[WAY_W-1:0]};
      set_rec = background_next(
        rec_reg[index*REC_W+:REC_W],
        port_hits(
          port_valid, port_index, index
        ),
        write_dirty,
        write_poison,
        write1_poison,
        scrub_poison,
        read_yield
      );
      set_rec = snoop_next(
        set_rec,
        snp_state_write && (snp_index == index),
        snp_wait_write && (snp_index == index),
        snp_state
      );
      set_rec = victim_next(set_rec, victim_write && (victim_index == index), ca_vic_valid);
      lk_recs[w*REC_W+:REC_W] = set_rec;
      if (victim_write && (victim_index == index)) begin
        lk_match[w] = (lk_tag == miss_tag);
      end else begin
        lk_match[w] = (set_rec[REC_STATE+:STATE_W] != WS_INV) && (tag_reg[index] == lk_tag);
      end
    end
    ca_lk_hit = lk_match != {NUM_WAY{1'b0}};
    ca_lk_way = lowest(lk_match);
    lk_index = {lk_set, ca_lk_way};
    set_rec = lk_recs[ca_lk_way*REC_W+:REC_W];
    ca_lk_state = ca_lk_hit ? set_rec[REC_STATE+:STATE_W] : WS_INV;
    lk_tree = (victim_write && (miss_set == lk_set)) ? miss_touch : plru_reg[lk_set*PLRU_W+:PLRU_W];
    lk_touch = plru_touch(lk_tree, ca_lk_way);
    lk_pin = lk_valid && lk_alloc && ca_lk_hit;
  end

  // NEXT WAY STATE
  // Each way applies the updates of the cycle in the order above: background ports,
  // snoop match, victim pick, lookup pin.
  reg     [       REC_W-1:0] way_rec;
  reg     [     NUM_SET-1:0] usable_next;
  reg     [NUM_WAYS_ALL-1:0] allowed_next;
  integer                    e;
  integer                    set;

  always @(*) begin
    for (e = 0; e < NUM_WAYS_ALL; e = e + 1) begin
      way_rec = background_next(
        rec_reg[e*REC_W+:REC_W],
        port_hits(
          port_valid, port_index, e[INDEX_W-1:0]
        ),
        write_dirty,
        write_poison,
        write1_poison,
        scrub_poison,
        read_yield
      );
      way_rec = snoop_next(
        way_rec,
        snp_state_write && (snp_index == e[INDEX_W-1:0]),
        snp_wait_write && (snp_index == e[INDEX_W-1:0]),
        snp_state
      );
      way_rec =
          victim_next(way_rec, victim_write && (victim_index == e[INDEX_W-1:0]), ca_vic_valid);
      if (lk_pin && (lk_index == e[INDEX_W-1:0])) begin
        way_rec[REC_CHAIN] = 1'b1;
      end
      state_next[e*STATE_W+:STATE_W] = way_rec[REC_STATE+:STATE_W];
      chain_pin_next[e] = way_rec[REC_CHAIN];
      fill_pin_next[e] = way_rec[REC_FILL];
      scrub_pin_next[e] = way_rec[REC_SCRUB];
      dirty_next[e] = way_rec[REC_DIRTY];
      victim_dirty_next[e] = way_rec[REC_VICTIM_DIRTY];
      rdo_due_next[e] = way_rec[REC_RDO_DUE];
      poison_next[e] = way_rec[REC_POISON];
      yield_next[e] = way_rec[REC_YIELD];
      snp_wait_next[e] = way_rec[REC_SNP_WAIT];
      allowed_next[e] = allowed_of(way_rec, er_quarantine[e] || qrt_pending[e]);
    end

    for (set = 0; set < NUM_SET; set = set + 1) begin
      usable_next[set] = allowed_next[set*NUM_WAY+:NUM_WAY] != {NUM_WAY{1'b0}};
      plru_next[set*PLRU_W+:PLRU_W] = plru_reg[set*PLRU_W+:PLRU_W];
      if (victim_write && (miss_set == set[SET_W-1:0])) begin
        plru_next[set*PLRU_W+:PLRU_W] = miss_touch;
      end
      if (lk_pin && (lk_set == set[SET_W-1:0])) begin
        plru_next[set*PLRU_W+:PLRU_W] = lk_touch;
      end
    end
  end

  // SET PRESSURE YIELD AND QUARANTINE
  rfa_cache_yield #(
      .NUM_SET(NUM_SET),
      .NUM_WAY(NUM_WAY),
      .STATE_W(STATE_W)
  ) u_yield (
      .clk           (clk),
      .rst_n         (rst_n),
      .way_state     (state_reg),
      .way_chain_pin (chain_pin_reg),
      .way_fill_pin  (fill_pin_reg),
      .way_scrub_pin (scrub_pin_reg),
      .way_poison    (poison_reg),
      .way_yield     (yield_reg),
      .set_usable    (usable_reg),
      .er_quarantine (er_quarantine),
      .tr_press_valid(tr_press_valid),
      .tr_press_set  (tr_press_set),
      .tr_press_way  (tr_press_way),
      .ca_yld_valid  (ca_yld_valid),
      .ca_yld_set    (ca_yld_set),
      .ca_yld_way    (ca_yld_way),
      .co_yld_ready  (co_yld_ready),
      .ca_qrt_valid  (ca_qrt_valid),
      .ca_qrt_set    (ca_qrt_set),
      .ca_qrt_way    (ca_qrt_way),
      .qrt_pending   (qrt_pending)
  );

  assign yield_index = {ca_yld_set, ca_yld_way};
  assign ca_yld_line = {tag_reg[yield_index], ca_yld_set};

  // HOLD ARM
  always @(posedge clk) begin
    if (!rst_n) begin
      ca_hold_valid <= 2'd0;
    end else begin
      ca_hold_valid[HOLD_SNOOP] <= co_snp_valid && snp_arm;
      ca_hold_valid[HOLD_YIELD] <= yield_fire;
    end
  end

  always @(posedge clk) begin
    ca_hold_set[HOLD_SNOOP*SET_W+:SET_W] <= snp_set;
    ca_hold_set[HOLD_YIELD*SET_W+:SET_W] <= ca_yld_set;
    ca_hold_way[HOLD_SNOOP*WAY_W+:WAY_W] <= ca_snp_way;
    ca_hold_way[HOLD_YIELD*WAY_W+:WAY_W] <= ca_yld_way;
  end

  // STATE REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= {(NUM_WAYS_ALL * STATE_W) {1'b0}};
      chain_pin_reg    <= {NUM_WAYS_ALL{1'b0}};
      fill_pin_reg     <= {NUM_WAYS_ALL{1'b0}};
      scrub_pin_reg    <= {NUM_WAYS_ALL{1'b0}};
      dirty_reg        <= {NUM_WAYS_ALL{1'b0}};
      victim_dirty_reg <= {NUM_WAYS_ALL{1'b0}};
      rdo_due_reg      <= {NUM_WAYS_ALL{1'b0}};
      poison_reg       <= {NUM_WAYS_ALL{1'b0}};
      yield_reg        <= {NUM_WAYS_ALL{1'b0}};
      snp_wait_reg     <= {NUM_WAYS_ALL{1'b0}};
      plru_reg         <= {(NUM_SET * PLRU_W) {1'b0}};
      usable_reg       <= {NUM_SET{1'b1}};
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
    if (victim_write) begin
      tag_reg[victim_index] <= miss_tag;
    end
  end

  // OUTPUTS
  generate
    for (g = 0; g < NUM_WAYS_ALL; g = g + 1) begin : g_pin
      assign way_pinned[g] = chain_pin_reg[g] || fill_pin_reg[g] || scrub_pin_reg[g]
                             || (state_reg[g*STATE_W+:STATE_W] == WS_SNOOPED);
    end
  endgenerate

  assign way_state        = state_reg;
  assign way_rdo_due      = rdo_due_reg;
  assign way_dirty        = dirty_reg;
  assign way_victim_dirty = victim_dirty_reg;
  assign way_yield        = yield_reg;
  assign ca_set_usable    = usable_reg;
  assign ca_vic_line      = {miss_tags[pick_way*TAG_W+:TAG_W], miss_set};

endmodule
