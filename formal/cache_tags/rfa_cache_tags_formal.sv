// Formal wrapper for rfa_cache_tags: exclusive ownership, victim picks and pins at a small size.
`include "rfa_widths.vh"

module rfa_cache_tags_formal #(
    parameter integer NUM_SET = 2,
    parameter integer NUM_WAY = 2,
    parameter integer SET_W = $clog2(NUM_SET),
    parameter integer WAY_W = $clog2(NUM_WAY),
    parameter integer INDEX_W = SET_W + WAY_W,
    parameter integer NUM_WAYS_ALL = NUM_SET * NUM_WAY,
    parameter integer LINE_W = `RFA_LINE_W,
    parameter integer USED_TAG_W = 1  // low tag bits left free, the others are zero
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    lk_valid,
    input wire [      LINE_W-1:0] lk_line,
    input wire                    lk_alloc,
    input wire                    tr_chain_end_valid,
    input wire [       SET_W-1:0] tr_chain_end_set,
    input wire [       WAY_W-1:0] tr_chain_end_way,
    input wire                    co_snp_valid,
    input wire [      LINE_W-1:0] co_snp_line,
    input wire                    tr_miss_valid,
    input wire [      LINE_W-1:0] tr_miss_line,
    input wire                    tr_miss_new,
    input wire                    co_mb_ok,
    input wire                    tr_press_valid,
    input wire [       SET_W-1:0] tr_press_set,
    input wire [       WAY_W-1:0] tr_press_way,
    input wire                    co_yld_ready,
    input wire [NUM_WAYS_ALL-1:0] er_quarantine,
    input wire                    fill_done_valid,
    input wire [     INDEX_W-1:0] fill_done_index,
    input wire                    rdo_accept_valid,
    input wire [     INDEX_W-1:0] rdo_accept_index,
    input wire                    rdo_read_valid,
    input wire [     INDEX_W-1:0] rdo_read_index,
    input wire [             1:0] rdo_read_kind,
    input wire                    write_valid,
    input wire [     INDEX_W-1:0] write_index,
    input wire                    write_poison,
    input wire                    write_dirty,
    input wire                    write1_valid,
    input wire [     INDEX_W-1:0] write1_index,
    input wire                    write1_poison,
    input wire                    scrub_pin_set,
    input wire [     INDEX_W-1:0] scrub_pin_set_index,
    input wire                    scrub_pin_clear,
    input wire [     INDEX_W-1:0] scrub_pin_clear_index,
    input wire                    scrub_poison,
    input wire [     INDEX_W-1:0] sym_way,    // followed way, held by assumption
    input wire [       WAY_W-1:0] sym_other   // second way of the same set
);

  localparam integer STATE_W = 3;
  localparam integer TAG_W = LINE_W - SET_W;
  localparam [STATE_W-1:0] WS_INV = 3'd0;
  localparam [STATE_W-1:0] WS_PEND = 3'd1;
  localparam [STATE_W-1:0] WS_VALID = 3'd2;
  localparam [STATE_W-1:0] WS_HELD = 3'd3;
  localparam [STATE_W-1:0] WS_SNOOPED = 3'd4;
  localparam [STATE_W-1:0] WS_REACQ = 3'd5;
  localparam [2:0] SK_IDLE = 3'd1;
  localparam [2:0] SK_CHAIN = 3'd2;
  localparam [1:0] RK_VICTIM = 2'd0;
  localparam [1:0] RK_YIELD = 2'd2;

  wire                            ca_lk_hit;
  wire [               SET_W-1:0] ca_lk_set;
  wire [               WAY_W-1:0] ca_lk_way;
  wire [                     2:0] ca_lk_state;
  wire [                     2:0] ca_snp_kind;
  wire [               SET_W-1:0] ca_snp_set;
  wire [               WAY_W-1:0] ca_snp_way;
  wire                            ca_miss_ack;
  wire [               SET_W-1:0] ca_miss_set;
  wire [               WAY_W-1:0] ca_miss_way;
  wire [              LINE_W-1:0] ca_miss_line;
  wire                            ca_vic_valid;
  wire [              LINE_W-1:0] ca_vic_line;
  wire [             NUM_SET-1:0] ca_set_usable;
  wire [                     1:0] ca_hold_valid;
  wire [             2*SET_W-1:0] ca_hold_set;
  wire [             2*WAY_W-1:0] ca_hold_way;
  wire                            ca_yld_valid;
  wire [               SET_W-1:0] ca_yld_set;
  wire [               WAY_W-1:0] ca_yld_way;
  wire [              LINE_W-1:0] ca_yld_line;
  wire                            ca_qrt_valid;
  wire [               SET_W-1:0] ca_qrt_set;
  wire [               WAY_W-1:0] ca_qrt_way;
  wire [NUM_WAYS_ALL*STATE_W-1:0] way_state;
  wire [        NUM_WAYS_ALL-1:0] way_pinned;
  wire [        NUM_WAYS_ALL-1:0] way_rdo_due;
  wire [        NUM_WAYS_ALL-1:0] way_dirty;
  wire [        NUM_WAYS_ALL-1:0] way_victim_dirty;
  wire [        NUM_WAYS_ALL-1:0] way_yield;

  rfa_cache_tags #(
      .NUM_SET(NUM_SET),
      .NUM_WAY(NUM_WAY)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lk_valid             (lk_valid),
      .lk_line              (lk_line),
      .lk_alloc             (lk_alloc),
      .tr_chain_end_valid   (tr_chain_end_valid),
      .tr_chain_end_set     (tr_chain_end_set),
      .tr_chain_end_way     (tr_chain_end_way),
      .co_snp_valid         (co_snp_valid),
      .co_snp_line          (co_snp_line),
      .tr_miss_valid        (tr_miss_valid),
      .tr_miss_line         (tr_miss_line),
      .tr_miss_new          (tr_miss_new),
      .co_mb_ok             (co_mb_ok),
      .tr_press_valid       (tr_press_valid),
      .tr_press_set         (tr_press_set),
      .tr_press_way         (tr_press_way),
      .co_yld_ready         (co_yld_ready),
      .er_quarantine        (er_quarantine),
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
      .ca_lk_hit            (ca_lk_hit),
      .ca_lk_set            (ca_lk_set),
      .ca_lk_way            (ca_lk_way),
      .ca_lk_state          (ca_lk_state),
      .ca_snp_kind          (ca_snp_kind),
      .ca_snp_set           (ca_snp_set),
      .ca_snp_way           (ca_snp_way),
      .ca_miss_ack          (ca_miss_ack),
      .ca_miss_set          (ca_miss_set),
      .ca_miss_way          (ca_miss_way),
      .ca_miss_line         (ca_miss_line),
      .ca_vic_valid         (ca_vic_valid),
      .ca_vic_line          (ca_vic_line),
      .ca_set_usable        (ca_set_usable),
      .ca_hold_valid        (ca_hold_valid),
      .ca_hold_set          (ca_hold_set),
      .ca_hold_way          (ca_hold_way),
      .ca_yld_valid         (ca_yld_valid),
      .ca_yld_set           (ca_yld_set),
      .ca_yld_way           (ca_yld_way),
      .ca_yld_line          (ca_yld_line),
      .ca_qrt_valid         (ca_qrt_valid),
      .ca_qrt_set           (ca_qrt_set),
      .ca_qrt_way           (ca_qrt_way),
      .way_state            (way_state),
      .way_pinned           (way_pinned),
      .way_rdo_due          (way_rdo_due),
      .way_dirty            (way_dirty),
      .way_victim_dirty     (way_victim_dirty),
      .way_yield            (way_yield)
  );

  // RESET AT START
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // ENVIRONMENT
  // The pipeline never sets and clears a scrub pin of one way in one cycle, fills only a
  // PEND way, accepts a read-out only for a PEND, HELD or SNOOPED way without a scrub in
  // flight, reads a snoop or yield line only once it is SNOOPED and starts a scrub only on
  // an unpinned VALID way, each as the way state it is given shows it. It also starts no
  // scrub on a set that the miss shown in that cycle names. The tracker asks for a line
  // only when the set holds it in no way other than an INV or REACQ one, except in the
  // cycle after the line was acknowledged, and a miss shown without tr_miss_new was shown
  // in the cycle before for the same set. rfa_err never clears a quarantine bit out of
  // reset, and sets one only in the cycle after ca_qrt_valid names the way. Lines differ
  // only in their set and low tag bits, so that lines meet in a set.
  localparam integer UPD_SCRUB_SET = 3;

  reg [NUM_WAYS_ALL-1:0] quarantine_reg;
  reg                    after_reset_reg;
  reg [NUM_WAYS_ALL-1:0] requested_reg;  // way named by ca_qrt_valid
  reg                    miss_shown_reg;
  reg [       SET_W-1:0] miss_set_reg;
  always @(posedge clk) begin
    quarantine_reg  <= er_quarantine;
    after_reset_reg <= rst_n;
    requested_reg   <= (rst_n && ca_qrt_valid) ? (1 << {ca_qrt_set, ca_qrt_way}) : '0;
    miss_shown_reg  <= rst_n && tr_miss_valid;
    miss_set_reg    <= tr_miss_line[SET_W-1:0];
  end

  reg              ack_seen_reg;
  reg [LINE_W-1:0] ack_line_reg;
  always @(posedge clk) begin
    ack_seen_reg <= rst_n && u_dut.victim_take;
    ack_line_reg <= tr_miss_line;
  end

  reg     line_present;
  integer w;
  always @(*) begin
    line_present = 1'b0;
    for (w = 0; w < NUM_WAY; w = w + 1) begin
      if ((way_state[{tr_miss_line[SET_W-1:0], w[WAY_W-1:0]}*STATE_W+:STATE_W] != WS_INV)
          && (way_state[{tr_miss_line[SET_W-1:0], w[WAY_W-1:0]}*STATE_W+:STATE_W] != WS_REACQ)
          && (u_dut.tag_reg[{tr_miss_line[SET_W-1:0], w[WAY_W-1:0]}]
              == tr_miss_line[LINE_W-1:SET_W])) begin
        line_present = 1'b1;
      end
    end
  end

  wire scrub_due_here = u_dut.upd_valid[UPD_SCRUB_SET]
      && (u_dut.upd_index[UPD_SCRUB_SET*INDEX_W+:INDEX_W] == rdo_accept_index);

  always @(*) begin
    assume (lk_line[LINE_W-1:SET_W+USED_TAG_W] == '0);
    assume (co_snp_line[LINE_W-1:SET_W+USED_TAG_W] == '0);
    assume (tr_miss_line[LINE_W-1:SET_W+USED_TAG_W] == '0);
    if (rst_n) begin
      assume (!(scrub_pin_set && scrub_pin_clear && (scrub_pin_set_index == scrub_pin_clear_index)));
      assume (!(tr_miss_valid && line_present && !(ack_seen_reg && (ack_line_reg == tr_miss_line))));
      assume (!fill_done_valid || (way_state[fill_done_index*STATE_W+:STATE_W] == WS_PEND));
      assume (!rdo_accept_valid || (way_state[rdo_accept_index*STATE_W+:STATE_W] == WS_PEND)
              || (way_state[rdo_accept_index*STATE_W+:STATE_W] == WS_HELD)
              || (way_state[rdo_accept_index*STATE_W+:STATE_W] == WS_SNOOPED));
      assume (!(rdo_read_valid && (rdo_read_kind != RK_VICTIM))
              || (way_state[rdo_read_index*STATE_W+:STATE_W] == WS_SNOOPED));
      assume (!scrub_pin_set || ((way_state[scrub_pin_set_index*STATE_W+:STATE_W] == WS_VALID)
              && !way_pinned[scrub_pin_set_index]));
      assume (!rdo_accept_valid || (!u_dut.scrub_pin_reg[rdo_accept_index] && !scrub_due_here));
      assume (!(scrub_pin_set && tr_miss_valid
                && (tr_miss_line[SET_W-1:0] == scrub_pin_set_index[INDEX_W-1:WAY_W])));
      assume (!(tr_miss_valid && !tr_miss_new)
              || (miss_shown_reg && (miss_set_reg == tr_miss_line[SET_W-1:0])));
      if (after_reset_reg) begin
        assume ((er_quarantine & quarantine_reg) == quarantine_reg);
        assume ((er_quarantine & ~quarantine_reg & ~requested_reg) == '0);
      end
    end
  end

  // SYMBOLIC WAYS
  reg [INDEX_W-1:0] sym_way_reg;
  reg [  WAY_W-1:0] sym_other_reg;
  always @(posedge clk) begin
    sym_way_reg   <= sym_way;
    sym_other_reg <= sym_other;
  end
  always @(*) begin
    if (started) begin
      assume (sym_way == sym_way_reg);
      assume (sym_other == sym_other_reg);
    end
  end

  wire [INDEX_W-1:0] other_way = {sym_way[INDEX_W-1:WAY_W], sym_other};
  wire               victim_here = u_dut.victim_take && (u_dut.victim_index == sym_way);
  wire               pin_here = u_dut.lk_pin && (u_dut.lk_pin_index == sym_way);

  // UPDATES OF THE CYCLE BEFORE
  // The tag stage applies an update in the cycle after the one it was produced in. A chain
  // end one cycle after a yield read-out of the way comes from the old chain and is dropped.
  wire yield_read_here = rdo_read_valid && (rdo_read_kind == RK_YIELD)
      && (rdo_read_index == sym_way);
  reg  yield_read_here_reg;
  reg  end_d;
  reg  yield_read_d;
  reg  read_d;
  reg  fill_d;
  reg  accept_d;
  reg  scrub_set_d;
  reg  scrub_clear_d;

  always @(posedge clk) begin
    yield_read_here_reg <= rst_n && yield_read_here;
    if (!rst_n) begin
      end_d         <= 1'b0;
      yield_read_d  <= 1'b0;
      read_d        <= 1'b0;
      fill_d        <= 1'b0;
      accept_d      <= 1'b0;
      scrub_set_d   <= 1'b0;
      scrub_clear_d <= 1'b0;
    end else begin
      end_d <= tr_chain_end_valid && ({tr_chain_end_set, tr_chain_end_way} == sym_way)
          && !yield_read_here_reg;
      yield_read_d <= yield_read_here;
      read_d <= rdo_read_valid && (rdo_read_kind != RK_VICTIM) && (rdo_read_index == sym_way);
      fill_d <= fill_done_valid && (fill_done_index == sym_way);
      accept_d <= rdo_accept_valid && (rdo_accept_index == sym_way);
      scrub_set_d <= scrub_pin_set && (scrub_pin_set_index == sym_way);
      scrub_clear_d <= scrub_pin_clear && (scrub_pin_clear_index == sym_way);
    end
  end

  // PINS SEEN FROM OUTSIDE
  // A pin is taken by an allocated hit in I3 or by a miss, and dropped by the chain end or
  // a yield read-out. A fill pin lasts from the miss to the fill, a scrub pin from its set
  // to its clear, each from the cycle after the update.
  reg              chain_held_reg;
  reg              fill_held_reg;
  reg              scrub_held_reg;
  reg              line_known_reg;
  reg [LINE_W-1:0] line_reg;

  wire chain_pin_now = chain_held_reg && !end_d && !yield_read_d;
  wire fill_pin_now = fill_held_reg && !fill_d;
  wire scrub_pin_now = (scrub_held_reg || scrub_set_d) && !scrub_clear_d;

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_held_reg <= 1'b0;
      fill_held_reg  <= 1'b0;
      scrub_held_reg <= 1'b0;
      line_known_reg <= 1'b0;
    end else begin
      chain_held_reg <= chain_pin_now || pin_here || victim_here;
      fill_held_reg  <= fill_pin_now || victim_here;
      scrub_held_reg <= scrub_pin_now;
      if (victim_here) begin
        line_known_reg <= 1'b1;
        line_reg       <= tr_miss_line;
      end
    end
  end

  wire [TAG_W-1:0] tag_here = u_dut.tag_reg[sym_way];
  wire [TAG_W-1:0] tag_other = u_dut.tag_reg[other_way];
  wire [STATE_W-1:0] state_here = u_dut.state_reg[sym_way*STATE_W+:STATE_W];
  wire [STATE_W-1:0] state_other = u_dut.state_reg[other_way*STATE_W+:STATE_W];
  wire [STATE_W-1:0] state_next_here = u_dut.state_next[sym_way*STATE_W+:STATE_W];
  wire [STATE_W-1:0] view_here = way_state[sym_way*STATE_W+:STATE_W];

  // OWNERSHIP
  // A way holds its line Unique only in VALID and HELD, and only those states let the
  // pipeline issue to it or write it. A way is taken from its line by a snoop that finds
  // no chain, a read-out for a snoop or yield, or a victim pick, and is owned again only
  // after a fill.
  wire owned_here = (state_here == WS_VALID) || (state_here == WS_HELD);
  wire owned_next = (state_next_here == WS_VALID) || (state_next_here == WS_HELD);
  wire snoop_take_here = co_snp_valid && u_dut.snp_state_write
      && (u_dut.snp_state == WS_SNOOPED) && (u_dut.snp_index == sym_way);
  wire take_here = snoop_take_here || (accept_d && (state_here != WS_PEND)) || read_d
      || victim_here;

  reg taken_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg <= 1'b0;
    end else if (take_here) begin
      taken_reg <= 1'b1;
    end else if (fill_d) begin
      taken_reg <= 1'b0;
    end
  end

  // The registered candidate of the set and a read-out read record, for the induction
  localparam integer UPD_RDO_ACCEPT = 5;
  localparam integer UPD_RDO_READ = 6;
  wire [SET_W-1:0] sym_set = sym_way[INDEX_W-1:WAY_W];
  wire candidate_here = u_dut.usable_reg[sym_set]
      && (u_dut.u_victim.cand_way_reg[sym_set*WAY_W+:WAY_W] == sym_way[WAY_W-1:0]);
  localparam integer UPD_YIELD = 7;
  localparam integer UPD_FILL = 8;
  wire read_record_here = u_dut.upd_valid[UPD_RDO_READ]
      && (u_dut.upd_index[UPD_RDO_READ*INDEX_W+:INDEX_W] == sym_way);
  wire yield_record_here = u_dut.upd_valid[UPD_YIELD]
      && (u_dut.upd_index[UPD_YIELD*INDEX_W+:INDEX_W] == sym_way);
  wire fill_record_here = u_dut.upd_valid[UPD_FILL]
      && (u_dut.upd_index[UPD_FILL*INDEX_W+:INDEX_W] == sym_way);
  wire accept_record_here = u_dut.upd_valid[UPD_RDO_ACCEPT]
      && (u_dut.upd_index[UPD_RDO_ACCEPT*INDEX_W+:INDEX_W] == sym_way);
  wire scrub_record_here = u_dut.upd_valid[UPD_SCRUB_SET]
      && (u_dut.upd_index[UPD_SCRUB_SET*INDEX_W+:INDEX_W] == sym_way);
  wire pick_here = victim_here && (u_dut.u_victim.miss_own == '0);  // the candidate taken

  // The candidate of a cycle is chosen without the pick and the snoop match of that cycle
  wire snoop_state_here = co_snp_valid && u_dut.snp_state_write && (u_dut.snp_index == sym_way);
  reg  ack_here_reg;
  reg  snoop_state_here_reg;
  reg  line_due_here_reg;
  always @(posedge clk) begin
    ack_here_reg         <= rst_n && victim_here;
    snoop_state_here_reg <= rst_n && snoop_state_here;
    line_due_here_reg    <= view_here == WS_VALID;
  end

  // A pick that the registered snoop take or the scan pointer refuses
  wire miss_here = tr_miss_valid && !tr_miss_new && co_mb_ok && !ca_miss_ack
      && (tr_miss_line[SET_W-1:0] == sym_set) && (u_dut.u_victim.miss_own == '0);
  wire scan_here = (u_dut.qscan_index == sym_way) && u_dut.u_victim.way_marked[sym_way[WAY_W-1:0]];

  // The way whose yield keep flag is loaded in this cycle, for a yield that is open or opens
  wire [INDEX_W-1:0] keep_index = u_dut.u_yield.load_press ? u_dut.u_yield.press_index
      : (u_dut.u_yield.load_evict ? u_dut.u_yield.qscan_reg : u_dut.u_yield.yield_index);
  wire keep_read = u_dut.u_yield.load_press || u_dut.u_yield.load_evict
      || u_dut.u_yield.yield_valid_reg;
  wire evict_open = u_dut.u_yield.yield_valid_reg && u_dut.u_yield.yield_evict_reg;

  // PROPERTIES
  always @(*) begin
    if (started && rst_n) begin
      a_owned_by_fill : assert (owned_here || !owned_next || fill_d);
      a_take_ends_ownership : assert (!take_here || !owned_next);
      a_taken_not_owned : assert (!taken_reg || !owned_here);
      a_state_legal : assert (state_here <= WS_REACQ);
      a_pinned_keeps_ownership :
      assert (!owned_here || owned_next || !(chain_pin_now || scrub_pin_now) || accept_d);

      a_victim_no_fill_pin : assert (!victim_here || !fill_pin_now);
      a_victim_no_scrub_pin :
      assert (!victim_here || (!scrub_pin_now
              && !(scrub_pin_set && (scrub_pin_set_index == sym_way))));
      a_victim_own_line :
      assert (!victim_here || !chain_pin_now || (line_known_reg && (tr_miss_line == line_reg)));
      a_victim_quarantine :
      assert (!victim_here || !er_quarantine[sym_way] || (line_known_reg && (tr_miss_line == line_reg)));
      a_one_take : assert (!(victim_here && co_snp_valid && u_dut.snp_state_write
                             && (u_dut.snp_index == sym_way)));
      a_victim_not_held :
      assert (!victim_here || (view_here == WS_INV) || (view_here == WS_VALID)
              || (view_here == WS_REACQ));
      a_freed_way_held_back : assert (!(victim_here && yield_read_d));
      a_victim_not_quarantine_due :
      assert (!(ca_qrt_valid && ({ca_qrt_set, ca_qrt_way} == sym_way)
                && (victim_here || ack_here_reg)));
      a_victim_not_on_lookup :
      assert (!(victim_here && u_dut.i3_alloc && (u_dut.lk_pin_index == sym_way))
              || (view_here == WS_REACQ));
      a_ack_spacing : assert (!u_dut.victim_take || (!ca_miss_ack && !tr_miss_new));
      a_keep_not_on_pick :
      assert (!(u_dut.victim_take && (u_dut.victim_index == keep_index) && u_dut.u_yield.keep_next
                && keep_read));
      a_evict_yield_quarantined :
      assert (!evict_open || (after_reset_reg && quarantine_reg[u_dut.u_yield.yield_index]));
      a_snoop_sees_new_pin :
      assert (!(pin_here && co_snp_valid && u_dut.snp_state_write && (u_dut.snp_index == sym_way))
              || (u_dut.snp_state == WS_HELD));
      a_pinned_flag :
      assert (!(chain_pin_now || fill_pin_now || scrub_pin_now) || way_pinned[sym_way]);
      a_one_way :
      assert (!((state_here != WS_INV) && (state_other != WS_INV) && (tag_here == tag_other))
                          || (sym_other == sym_way[WAY_W-1:0]));

      // Strengthening invariants for the induction
      a_chain_pin_shadow : assert (chain_held_reg == u_dut.chain_pin_reg[sym_way]);
      a_fill_pin_shadow : assert (fill_held_reg == u_dut.fill_pin_reg[sym_way]);
      a_scrub_pin_shadow : assert (scrub_held_reg == u_dut.scrub_pin_reg[sym_way]);
      a_line_shadow :
      assert ((state_here == WS_INV) || (line_known_reg
              && (line_reg == {tag_here, sym_way[INDEX_W-1:WAY_W]})));
      a_pin_not_on_empty_way : assert (!chain_held_reg || (state_here != WS_INV));
      a_scrub_pin_owned : assert (!scrub_held_reg || owned_here);
      a_fill_pin_pend : assert (fill_held_reg == (state_here == WS_PEND));
      a_read_record_snooped : assert (!read_record_here || (state_here == WS_SNOOPED));
      a_yield_record_owned : assert (!yield_record_here || owned_here);
      a_fill_record_pend : assert (!fill_record_here || (state_here == WS_PEND));
      a_candidate_allowed :
      assert (!candidate_here || ack_here_reg || snoop_state_here_reg
              || (((state_here == WS_INV) || (state_here == WS_VALID)
              || (state_here == WS_REACQ)) && !chain_held_reg && !fill_held_reg
              && !scrub_held_reg));

      // The decisions that the pick no longer vetoes never name the candidate it takes. A
      // REACQ way of the miss line was never vetoed.
      a_rdo_record_not_on_usable :
      assert (!(candidate_here && miss_here && u_dut.u_victim.cand_hits[UPD_RDO_ACCEPT]));
      a_yield_take_not_on_usable :
      assert (!(candidate_here && miss_here && u_dut.yield_fire && (u_dut.yield_index == sym_way)));
      a_victim_not_on_accept :
      assert (!(pick_here && ((rdo_accept_valid && (rdo_accept_index == sym_way))
                || accept_record_here)));
      a_victim_not_on_yield_take :
      assert (!(pick_here && u_dut.yield_fire && (u_dut.yield_index == sym_way)));
      a_victim_not_on_scrub_start :
      assert (!(pick_here && ((scrub_pin_set && (scrub_pin_set_index == sym_way))
                || scrub_record_here)));
      a_victim_not_quarantined : assert (!(pick_here && er_quarantine[sym_way]));
      a_victim_line_out : assert (!ack_here_reg || (ca_vic_valid == line_due_here_reg));
    end
  end

  // REACHABILITY
  always @(*) begin
    if (started && rst_n) begin
      c_snoop_takes_idle : cover (snoop_take_here);
      c_yield_read : cover (yield_read_here);
      c_victim_of_valid : cover (victim_here && (view_here == WS_VALID));
      c_reacquire_own_way : cover (victim_here && (view_here == WS_REACQ));
      c_taken_refilled : cover (taken_reg && fill_d);
      c_snoop_on_new_pin : cover (pin_here && co_snp_valid && u_dut.snp_state_write
                                  && (u_dut.snp_index == sym_way));
      c_pick_after_snoop_take : cover (candidate_here && miss_here && snoop_state_here_reg);
      c_pick_under_scan : cover (candidate_here && miss_here && scan_here && !ca_qrt_valid);
      c_pick_beside_kept_yield : cover (u_dut.victim_take && keep_read && u_dut.u_yield.keep_next);
      c_pick_after_pick : cover (candidate_here && ack_here_reg && tr_miss_valid && co_mb_ok);
    end
  end

endmodule
