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
    output wire                   ca_lk_hit,
    output wire [      SET_W-1:0] ca_lk_set,
    output wire [      WAY_W-1:0] ca_lk_way,
    output wire [    STATE_W-1:0] ca_lk_state,

    // CHAIN END
    input wire             tr_chain_end_valid,
    input wire [SET_W-1:0] tr_chain_end_set,
    input wire [WAY_W-1:0] tr_chain_end_way,

    // SNOOP MATCH
    input  wire                    co_snp_valid,
    input  wire [ `RFA_LINE_W-1:0] co_snp_line,
    output wire [SNOOP_KIND_W-1:0] ca_snp_kind,
    output wire [       SET_W-1:0] ca_snp_set,
    output wire [       WAY_W-1:0] ca_snp_way,

    // MISS AND VICTIM
    input  wire                   tr_miss_valid,
    input  wire [`RFA_LINE_W-1:0] tr_miss_line,
    input  wire                   co_mb_ok,
    output wire                   ca_miss_ack,
    output wire [      SET_W-1:0] ca_miss_set,
    output wire [      WAY_W-1:0] ca_miss_way,
    output wire                   ca_vic_valid,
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

  // WAY STATES
  localparam [STATE_W-1:0] WS_INV = 3'd0;
  localparam [STATE_W-1:0] WS_PEND = 3'd1;
  localparam [STATE_W-1:0] WS_VALID = 3'd2;
  localparam [STATE_W-1:0] WS_SNOOPED = 3'd4;
  localparam [STATE_W-1:0] WS_REACQ = 3'd5;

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
  wire [SET_W-1:0] miss_set = tr_miss_line[SET_W-1:0];
  wire [TAG_W-1:0] miss_tag = tr_miss_line[LINE_W-1:SET_W];
  wire [SET_W-1:0] lk_set = lk_line[SET_W-1:0];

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

  // CYCLE VIEW
  // Every way applies the pipeline updates of this cycle that name it. The snoop match,
  // the lookup and the victim pick all read this view, and none reads the result of
  // another.
  wire [NUM_WAYS_ALL*STATE_W-1:0] view_state;
  wire [        NUM_WAYS_ALL-1:0] view_chain_pin;
  wire [        NUM_WAYS_ALL-1:0] view_fill_pin;
  wire [        NUM_WAYS_ALL-1:0] view_scrub_pin;
  wire [        NUM_WAYS_ALL-1:0] view_dirty;
  wire [        NUM_WAYS_ALL-1:0] view_victim_dirty;
  wire [        NUM_WAYS_ALL-1:0] view_rdo_due;
  wire [        NUM_WAYS_ALL-1:0] view_poison;
  wire [        NUM_WAYS_ALL-1:0] view_yield;
  wire [        NUM_WAYS_ALL-1:0] view_snp_wait;
  wire                            yield_fire = ca_yld_valid && co_yld_ready;
  wire [             INDEX_W-1:0] yield_index;

  rfa_cache_view #(
      .NUM_SET    (NUM_SET),
      .NUM_WAY    (NUM_WAY),
      .STATE_W    (STATE_W),
      .READ_KIND_W(READ_KIND_W)
  ) u_view (
      .clk                  (clk),
      .rst_n                (rst_n),
      .way_state            (state_reg),
      .way_chain_pin        (chain_pin_reg),
      .way_fill_pin         (fill_pin_reg),
      .way_scrub_pin        (scrub_pin_reg),
      .way_dirty            (dirty_reg),
      .way_victim_dirty     (victim_dirty_reg),
      .way_rdo_due          (rdo_due_reg),
      .way_poison           (poison_reg),
      .way_yield            (yield_reg),
      .way_snp_wait         (snp_wait_reg),
      .tr_chain_end_valid   (tr_chain_end_valid),
      .tr_chain_end_set     (tr_chain_end_set),
      .tr_chain_end_way     (tr_chain_end_way),
      .fill_done_valid      (fill_done_valid),
      .fill_done_index      (fill_done_index),
      .rdo_accept_valid     (rdo_accept_valid),
      .rdo_accept_index     (rdo_accept_index),
      .rdo_read_valid       (rdo_read_valid),
      .rdo_read_index       (rdo_read_index),
      .rdo_read_kind        (rdo_read_kind),
      .write_valid          (write_valid),
      .write_index          (write_index),
      .write_poison         (write_poison),
      .write_dirty          (write_dirty),
      .write1_valid         (write1_valid),
      .write1_index         (write1_index),
      .write1_poison        (write1_poison),
      .scrub_pin_set        (scrub_pin_set),
      .scrub_pin_set_index  (scrub_pin_set_index),
      .scrub_pin_clear      (scrub_pin_clear),
      .scrub_pin_clear_index(scrub_pin_clear_index),
      .scrub_poison         (scrub_poison),
      .yield_fire           (yield_fire),
      .yield_index          (yield_index),
      .view_state           (view_state),
      .view_chain_pin       (view_chain_pin),
      .view_fill_pin        (view_fill_pin),
      .view_scrub_pin       (view_scrub_pin),
      .view_dirty           (view_dirty),
      .view_victim_dirty    (view_victim_dirty),
      .view_rdo_due         (view_rdo_due),
      .view_poison          (view_poison),
      .view_yield           (view_yield),
      .view_snp_wait        (view_snp_wait)
  );

  wire [NUM_WAYS_ALL*REC_W-1:0] view_rec;
  wire [NUM_WAYS_ALL*TAG_W-1:0] tag_flat;

  genvar g;
  generate
    for (g = 0; g < NUM_WAYS_ALL; g = g + 1) begin : g_rec
      assign view_rec[g*REC_W+:REC_W] = {
        view_snp_wait[g],
        view_yield[g],
        view_poison[g],
        view_rdo_due[g],
        view_victim_dirty[g],
        view_dirty[g],
        view_scrub_pin[g],
        view_fill_pin[g],
        view_chain_pin[g],
        view_state[g*STATE_W+:STATE_W]
      };
      assign tag_flat[g*TAG_W+:TAG_W] = tag_reg[g];
    end
  endgenerate

  // DECISION INPUTS
  wire    [NUM_WAYS_ALL-1:0] qrt_pending;
  wire    [NUM_WAYS_ALL-1:0] way_blocked = er_quarantine | qrt_pending;
  reg     [NUM_WAYS_ALL-1:0] view_idle;
  reg     [NUM_WAYS_ALL-1:0] view_reacq;
  reg     [     STATE_W-1:0] view_st;
  integer                    v;

  always @(*) begin
    for (v = 0; v < NUM_WAYS_ALL; v = v + 1) begin
      view_st = view_state[v*STATE_W+:STATE_W];
      view_idle[v] = (view_st == WS_VALID) && !view_chain_pin[v] && !view_scrub_pin[v]
          && !view_yield[v];
      view_reacq[v] = (view_st == WS_REACQ);
    end
  end

  // NEXT STATE SUMMARY, FOR THE VICTIM CANDIDATES AND USABLE SETS
  reg  [     NUM_SET-1:0] usable_next;
  reg  [NUM_WAYS_ALL-1:0] allowed_next;
  reg  [NUM_WAYS_ALL-1:0] empty_next;
  reg  [NUM_WAYS_ALL-1:0] valid_next;

  // SNOOP MATCH AND LOOKUP
  wire                    snp_arm;
  wire                    snp_state_write;
  wire                    snp_wait_write;
  wire [     STATE_W-1:0] snp_state;

  rfa_cache_match #(
      .NUM_SET     (NUM_SET),
      .NUM_WAY     (NUM_WAY),
      .STATE_W     (STATE_W),
      .SNOOP_KIND_W(SNOOP_KIND_W)
  ) u_match (
      .view_state     (view_state),
      .view_idle      (view_idle),
      .view_snp_wait  (view_snp_wait),
      .way_tag        (tag_flat),
      .co_snp_valid   (co_snp_valid),
      .co_snp_line    (co_snp_line),
      .ca_snp_kind    (ca_snp_kind),
      .ca_snp_way     (ca_snp_way),
      .snp_arm        (snp_arm),
      .snp_state_write(snp_state_write),
      .snp_wait_write (snp_wait_write),
      .snp_state      (snp_state),
      .lk_line        (lk_line),
      .ca_lk_hit      (ca_lk_hit),
      .ca_lk_way      (ca_lk_way),
      .ca_lk_state    (ca_lk_state)
  );

  wire lk_pin = lk_valid && lk_alloc && ca_lk_hit;

  // VICTIM PICK
  rfa_cache_victim #(
      .NUM_SET(NUM_SET),
      .NUM_WAY(NUM_WAY)
  ) u_victim (
      .clk                (clk),
      .rst_n              (rst_n),
      .next_candidate     (allowed_next),
      .next_empty         (empty_next),
      .next_valid         (valid_next),
      .next_tree          (plru_next),
      .way_reacq          (view_reacq),
      .way_tag            (tag_flat),
      .set_usable         (usable_reg),
      .way_blocked        (way_blocked),
      .tr_miss_valid      (tr_miss_valid),
      .tr_miss_line       (tr_miss_line),
      .co_mb_ok           (co_mb_ok),
      .ca_miss_ack        (ca_miss_ack),
      .ca_miss_way        (ca_miss_way),
      .ca_vic_valid       (ca_vic_valid),
      .ca_vic_line        (ca_vic_line),
      .snp_take           (snp_state_write),
      .snp_set            (snp_set),
      .snp_way            (ca_snp_way),
      .lk_pin             (lk_pin),
      .lk_line            (lk_line),
      .lk_way             (ca_lk_way),
      .scrub_pin_set      (scrub_pin_set),
      .scrub_pin_set_index(scrub_pin_set_index),
      .rdo_accept_valid   (rdo_accept_valid),
      .rdo_accept_index   (rdo_accept_index),
      .yield_fire         (yield_fire),
      .yield_index        (yield_index)
  );

  // NEXT WAY STATE
  // After its cycle view, each way applies the decisions that name it: snoop match, lookup
  // pin, victim pick.
  wire    [INDEX_W-1:0] snp_index = {snp_set, ca_snp_way};
  wire    [INDEX_W-1:0] lk_index = {lk_set, ca_lk_way};
  wire    [INDEX_W-1:0] victim_index = {miss_set, ca_miss_way};
  wire                  victim_write = ca_miss_ack;
  reg     [  REC_W-1:0] way_rec;
  reg     [ PLRU_W-1:0] set_tree;
  reg     [ PLRU_W-1:0] lk_touch;
  reg     [ PLRU_W-1:0] victim_touch;
  integer               e;
  integer               set;

  always @(*) begin
    for (e = 0; e < NUM_WAYS_ALL; e = e + 1) begin
      way_rec = snoop_next(
        view_rec[e*REC_W+:REC_W],
        snp_state_write && (snp_index == e[INDEX_W-1:0]),
        snp_wait_write && (snp_index == e[INDEX_W-1:0]),
        snp_state
      );
      if (lk_pin && (lk_index == e[INDEX_W-1:0])) begin
        way_rec[REC_CHAIN] = 1'b1;
      end
      way_rec =
          victim_next(way_rec, victim_write && (victim_index == e[INDEX_W-1:0]), ca_vic_valid);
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
      allowed_next[e] = allowed_of(way_rec, way_blocked[e]);
      empty_next[e] = empty_of(way_rec[REC_STATE+:STATE_W]);
      valid_next[e] = (way_rec[REC_STATE+:STATE_W] == WS_VALID);
    end

    // Lookup touch, then victim touch. Both are computed outside the branches so that no
    // call result is held.
    for (set = 0; set < NUM_SET; set = set + 1) begin
      usable_next[set] = allowed_next[set*NUM_WAY+:NUM_WAY] != {NUM_WAY{1'b0}};
      set_tree = plru_reg[set*PLRU_W+:PLRU_W];
      lk_touch = plru_touch(set_tree, ca_lk_way);
      if (lk_pin && (lk_set == set[SET_W-1:0])) begin
        set_tree = lk_touch;
      end
      victim_touch = plru_touch(set_tree, ca_miss_way);
      if (victim_write && (miss_set == set[SET_W-1:0])) begin
        set_tree = victim_touch;
      end
      plru_next[set*PLRU_W+:PLRU_W] = set_tree;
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

endmodule
