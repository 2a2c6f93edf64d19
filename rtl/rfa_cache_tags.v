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

    // REQUEST LOOKUP (I1 TO I3)
    input  wire                   lk_valid,
    input  wire [`RFA_LINE_W-1:0] lk_line,
    input  wire                   lk_alloc,    // I3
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
    input  wire                   tr_miss_new,
    input  wire                   co_mb_ok,
    output wire                   ca_miss_ack,
    output wire [      SET_W-1:0] ca_miss_set,
    output wire [      WAY_W-1:0] ca_miss_way,
    output wire [`RFA_LINE_W-1:0] ca_miss_line,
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

    // WAY STATE TO THE PIPELINE, WITH THE UPDATE RECORDS APPLIED
    output wire [NUM_WAYS_ALL*STATE_W-1:0] way_state,
    output wire [        NUM_WAYS_ALL-1:0] way_pinned,
    output wire [        NUM_WAYS_ALL-1:0] way_rdo_due,
    output wire [        NUM_WAYS_ALL-1:0] way_dirty,
    output wire [        NUM_WAYS_ALL-1:0] way_victim_dirty,
    output wire [        NUM_WAYS_ALL-1:0] way_yield
);

  `include "rfa_defs.vh"
  `include "rfa_cache_way.vh"

  // SIZES
  localparam integer LINE_W = RFA_LINE_W;
  localparam integer TAG_W = LINE_W - SET_W;
  localparam integer PLRU_W = NUM_WAY - 1;  // tree bits of one set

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
  wire [SET_W-1:0] miss_set = tr_miss_line[SET_W-1:0];
  wire [TAG_W-1:0] miss_tag = tr_miss_line[LINE_W-1:SET_W];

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

  // REGISTERED WAY RECORDS
  wire [NUM_WAYS_ALL*REC_W-1:0] way_rec;
  wire [NUM_WAYS_ALL*TAG_W-1:0] tag_flat;

  genvar g;
  generate
    for (g = 0; g < NUM_WAYS_ALL; g = g + 1) begin : g_rec
      assign way_rec[g*REC_W+:REC_W] = {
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
      assign tag_flat[g*TAG_W+:TAG_W] = tag_reg[g];
    end
  endgenerate

  // UPDATE RECORDS
  wire                       yield_fire = ca_yld_valid && co_yld_ready;
  wire [        INDEX_W-1:0] yield_index = {ca_yld_set, ca_yld_way};
  wire [        NUM_UPD-1:0] upd_valid;
  wire [NUM_UPD*INDEX_W-1:0] upd_index;
  wire [     UPD_DATA_W-1:0] upd_data;

  rfa_cache_update #(
      .NUM_SET    (NUM_SET),
      .NUM_WAY    (NUM_WAY),
      .STATE_W    (STATE_W),
      .READ_KIND_W(READ_KIND_W)
  ) u_update (
      .clk                  (clk),
      .rst_n                (rst_n),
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
      .upd_valid            (upd_valid),
      .upd_index            (upd_index),
      .upd_data             (upd_data)
  );

  // SNOOP MATCH RESULT
  wire [  WAY_W-1:0] snp_way;
  wire               snp_arm;
  wire               snp_state_write;
  wire               snp_wait_write;
  wire [STATE_W-1:0] snp_state;
  wire [  SET_W-1:0] snp_set = co_snp_line[SET_W-1:0];
  wire [INDEX_W-1:0] snp_index = {snp_set, snp_way};

  // LOOKUP RECORDS
  wire               i2_valid;
  wire               i2_hit;
  wire [INDEX_W-1:0] i2_index;
  wire               i3_valid;
  wire               victim_take;
  wire [  WAY_W-1:0] victim_way;
  wire               victim_line_out;
  wire [ LINE_W-1:0] ack_line;

  rfa_cache_lookup #(
      .NUM_SET  (NUM_SET),
      .NUM_WAY  (NUM_WAY),
      .STATE_W  (STATE_W),
      .REC_WIDTH(REC_W)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .lk_valid       (lk_valid),
      .lk_line        (lk_line),
      .way_rec        (way_rec),
      .way_tag        (tag_flat),
      .upd_valid      (upd_valid),
      .upd_index      (upd_index),
      .upd_data       (upd_data),
      .snp_state_write(snp_state_write),
      .snp_state      (snp_state),
      .snp_index      (snp_index),
      .victim_take    (victim_take),
      .victim_way     (victim_way),
      .tr_miss_line   (tr_miss_line),
      .ack_valid      (ca_miss_ack),
      .ack_set        (ca_miss_set),
      .ack_way        (ca_miss_way),
      .ack_line       (ack_line),
      .i2_valid_reg   (i2_valid),
      .i2_hit_reg     (i2_hit),
      .i2_index       (i2_index),
      .i3_valid_reg   (i3_valid),
      .ca_lk_hit      (ca_lk_hit),
      .ca_lk_set      (ca_lk_set),
      .ca_lk_way      (ca_lk_way),
      .ca_lk_state    (ca_lk_state)
  );

  // The pin of an allocated I3 record is left off when a read-out read record empties the
  // way in this cycle. LOST reaches the tracker now and takes the way from the chain, and a
  // pin on the empty way would never be cleared.
  wire [INDEX_W-1:0] lk_pin_index = {ca_lk_set, ca_lk_way};
  wire [NUM_UPD-1:0] lk_pin_hits = way_hits(upd_valid, upd_index, lk_pin_index);
  wire               i3_alloc = i3_valid && ca_lk_hit && lk_alloc;
  wire               lk_pin = i3_alloc && !lk_pin_hits[UPD_RDO_READ];

  // SNOOP MATCH
  rfa_cache_match #(
      .NUM_SET     (NUM_SET),
      .NUM_WAY     (NUM_WAY),
      .STATE_W     (STATE_W),
      .REC_WIDTH   (REC_W),
      .SNOOP_KIND_W(SNOOP_KIND_W)
  ) u_match (
      .clk                (clk),
      .rst_n              (rst_n),
      .way_rec            (way_rec),
      .way_tag            (tag_flat),
      .upd_valid          (upd_valid),
      .upd_index          (upd_index),
      .upd_data           (upd_data),
      .lk_pin             (lk_pin),
      .lk_pin_index       (lk_pin_index),
      .scrub_pin_set      (scrub_pin_set),
      .scrub_pin_set_index(scrub_pin_set_index),
      .co_snp_valid       (co_snp_valid),
      .co_snp_line        (co_snp_line),
      .yield_fire         (yield_fire),
      .yield_index        (yield_index),
      .snp_way            (snp_way),
      .snp_arm            (snp_arm),
      .snp_state_write    (snp_state_write),
      .snp_wait_write     (snp_wait_write),
      .snp_state          (snp_state),
      .ca_snp_kind        (ca_snp_kind),
      .ca_snp_set         (ca_snp_set),
      .ca_snp_way         (ca_snp_way)
  );

  // CANDIDATE VIEW AND USABLE SETS
  // The candidates read the corrected state with the lookup pin. The usable flags read the
  // whole next state and the scan's request of this cycle too, so that they only lose ways
  // against the view the candidates were chosen from.
  wire                      qrt_ask;
  wire [       INDEX_W-1:0] qscan_index;
  wire [       INDEX_W-1:0] qrt_index = {ca_qrt_set, ca_qrt_way};
  reg  [       NUM_SET-1:0] usable_next;
  reg  [  NUM_WAYS_ALL-1:0] usable_way_next;
  reg  [  NUM_WAYS_ALL-1:0] cand_allowed;
  reg  [  NUM_WAYS_ALL-1:0] cand_empty;
  reg  [NUM_SET*PLRU_W-1:0] cand_tree;

  // VICTIM PICK
  rfa_cache_victim #(
      .NUM_SET  (NUM_SET),
      .NUM_WAY  (NUM_WAY),
      .STATE_W  (STATE_W),
      .REC_WIDTH(REC_W)
  ) u_victim (
      .clk            (clk),
      .rst_n          (rst_n),
      .next_candidate (cand_allowed),
      .next_empty     (cand_empty),
      .next_tree      (cand_tree),
      .way_rec        (way_rec),
      .way_tag        (tag_flat),
      .upd_valid      (upd_valid),
      .upd_index      (upd_index),
      .upd_data       (upd_data),
      .set_usable     (usable_reg),
      .qrt_valid      (ca_qrt_valid),
      .qrt_index      (qrt_index),
      .qscan_index    (qscan_index),
      .tr_miss_valid  (tr_miss_valid),
      .tr_miss_line   (tr_miss_line),
      .tr_miss_new    (tr_miss_new),
      .co_mb_ok       (co_mb_ok),
      .victim_take    (victim_take),
      .victim_way     (victim_way),
      .victim_line_out(victim_line_out),
      .ca_miss_ack    (ca_miss_ack),
      .ca_miss_set    (ca_miss_set),
      .ca_miss_way    (ca_miss_way),
      .ack_line_reg   (ack_line),
      .ca_vic_valid   (ca_vic_valid),
      .ca_vic_line    (ca_vic_line),
      .co_snp_valid   (co_snp_valid),
      .co_snp_line    (co_snp_line),
      .snp_take       (co_snp_valid && snp_state_write),
      .snp_index      (snp_index),
      .i2_valid       (i2_valid),
      .i2_hit         (i2_hit),
      .i2_index       (i2_index),
      .i3_pin         (i3_alloc),
      .i3_index       (lk_pin_index)
  );

  assign ca_miss_line = ack_line;

  // NEXT WAY STATE
  // Each way applies the update records of the cycle before, then the decisions that name
  // it: lookup pin, snoop match, victim pick. The candidate view is taken after the pin.
  wire    [INDEX_W-1:0] victim_index = {miss_set, victim_way};
  reg     [  REC_W-1:0] view_rec                              [0:NUM_WAYS_ALL-1];
  reg     [  REC_W-1:0] next_rec;
  reg                   blocked;
  reg     [ PLRU_W-1:0] set_tree;
  reg     [ PLRU_W-1:0] lk_touch;
  reg     [ PLRU_W-1:0] victim_touch;
  integer               v;
  integer               e;
  integer               set;

  always @(*) begin
    for (v = 0; v < NUM_WAYS_ALL; v = v + 1) begin
      view_rec[v] = way_update(way_rec[v*REC_W+:REC_W],
                               way_hits(upd_valid, upd_index, v[INDEX_W-1:0]), upd_data);
    end
  end

  always @(*) begin
    for (e = 0; e < NUM_WAYS_ALL; e = e + 1) begin
      next_rec = view_rec[e];
      if (lk_pin && (lk_pin_index == e[INDEX_W-1:0])) begin
        next_rec[REC_CHAIN] = 1'b1;
      end
      blocked = er_quarantine[e] || (ca_qrt_valid && (qrt_index == e[INDEX_W-1:0]));
      cand_allowed[e] = allowed_of(next_rec, blocked);
      cand_empty[e] = (next_rec[REC_STATE+:STATE_W] == WS_INV)
          || (next_rec[REC_STATE+:STATE_W] == WS_REACQ);
      next_rec = snoop_next(
        next_rec,
        snp_state_write && (snp_index == e[INDEX_W-1:0]),
        snp_wait_write && (snp_index == e[INDEX_W-1:0]),
        snp_state
      );
      next_rec =
          victim_next(next_rec, victim_take && (victim_index == e[INDEX_W-1:0]), victim_line_out);
      state_next[e*STATE_W+:STATE_W] = next_rec[REC_STATE+:STATE_W];
      chain_pin_next[e] = next_rec[REC_CHAIN];
      fill_pin_next[e] = next_rec[REC_FILL];
      scrub_pin_next[e] = next_rec[REC_SCRUB];
      dirty_next[e] = next_rec[REC_DIRTY];
      victim_dirty_next[e] = next_rec[REC_VICTIM_DIRTY];
      rdo_due_next[e] = next_rec[REC_RDO_DUE];
      poison_next[e] = next_rec[REC_POISON];
      yield_next[e] = next_rec[REC_YIELD];
      snp_wait_next[e] = next_rec[REC_SNP_WAIT];
      usable_way_next[e] =
          allowed_of(next_rec, blocked || (qrt_ask && (qscan_index == e[INDEX_W-1:0])));
    end

    // Lookup touch, then victim touch. Both are computed outside the branches so that no
    // call result is held. The candidates take the tree before the victim touch, because no
    // pick follows a pick.
    for (set = 0; set < NUM_SET; set = set + 1) begin
      usable_next[set] = usable_way_next[set*NUM_WAY+:NUM_WAY] != {NUM_WAY{1'b0}};
      set_tree = plru_reg[set*PLRU_W+:PLRU_W];
      lk_touch = plru_touch(set_tree, ca_lk_way);
      if (lk_pin && (ca_lk_set == set[SET_W-1:0])) begin
        set_tree = lk_touch;
      end
      cand_tree[set*PLRU_W+:PLRU_W] = set_tree;
      victim_touch = plru_touch(set_tree, victim_way);
      if (victim_take && (miss_set == set[SET_W-1:0])) begin
        set_tree = victim_touch;
      end
      plru_next[set*PLRU_W+:PLRU_W] = set_tree;
    end
  end

  // SET PRESSURE YIELD AND QUARANTINE
  rfa_cache_yield #(
      .NUM_SET  (NUM_SET),
      .NUM_WAY  (NUM_WAY),
      .STATE_W  (STATE_W),
      .REC_WIDTH(REC_W)
  ) u_yield (
      .clk            (clk),
      .rst_n          (rst_n),
      .way_rec        (way_rec),
      .way_tag        (tag_flat),
      .upd_valid      (upd_valid),
      .upd_index      (upd_index),
      .upd_data       (upd_data),
      .set_usable     (usable_reg),
      .er_quarantine  (er_quarantine),
      .lk_pin         (lk_pin),
      .lk_pin_index   (lk_pin_index),
      .snp_state_write(snp_state_write),
      .snp_index      (snp_index),
      .tr_press_valid (tr_press_valid),
      .tr_press_set   (tr_press_set),
      .tr_press_way   (tr_press_way),
      .ca_yld_valid   (ca_yld_valid),
      .ca_yld_set     (ca_yld_set),
      .ca_yld_way     (ca_yld_way),
      .ca_yld_line    (ca_yld_line),
      .co_yld_ready   (co_yld_ready),
      .ca_qrt_valid   (ca_qrt_valid),
      .ca_qrt_set     (ca_qrt_set),
      .ca_qrt_way     (ca_qrt_way),
      .qrt_ask        (qrt_ask),
      .qscan_index    (qscan_index)
  );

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
    ca_hold_way[HOLD_SNOOP*WAY_W+:WAY_W] <= snp_way;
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
    if (victim_take) begin
      tag_reg[victim_index] <= miss_tag;
    end
  end

  // OUTPUTS
  generate
    for (g = 0; g < NUM_WAYS_ALL; g = g + 1) begin : g_view
      assign way_state[g*STATE_W+:STATE_W] = view_rec[g][REC_STATE+:STATE_W];
      assign way_pinned[g] = pinned_of(view_rec[g]);
      assign way_rdo_due[g] = view_rec[g][REC_RDO_DUE];
      assign way_dirty[g] = view_rec[g][REC_DIRTY];
      assign way_victim_dirty[g] = view_rec[g][REC_VICTIM_DIRTY];
      assign way_yield[g] = view_rec[g][REC_YIELD];
    end
  endgenerate

  assign ca_set_usable = usable_reg;

endmodule
