// Simulation twin of the rfa_cache_tags proof: ownership, victim picks, pins and lookup records.
`include "rfa_widths.vh"

module rfa_cache_tags_formal_sva #(
    parameter integer NUM_SET = `RFA_NUM_SET,
    parameter integer NUM_WAY = `RFA_NUM_WAY,
    parameter integer SET_W = $clog2(NUM_SET),
    parameter integer WAY_W = $clog2(NUM_WAY),
    parameter integer INDEX_W = SET_W + WAY_W,
    parameter integer NUM_WAYS_ALL = NUM_SET * NUM_WAY,
    parameter integer LINE_W = `RFA_LINE_W,
    parameter integer TAG_W = LINE_W - SET_W
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire [        LINE_W-1:0] lk_line,
    input wire                      ca_lk_hit,
    input wire [         SET_W-1:0] ca_lk_set,
    input wire [         WAY_W-1:0] ca_lk_way,
    input wire [               2:0] ca_lk_state,
    input wire                      i3_valid,
    input wire                      i3_alloc,
    input wire                      lk_pin,
    input wire [       INDEX_W-1:0] lk_pin_index,
    input wire                      tr_chain_end_valid,
    input wire [         SET_W-1:0] tr_chain_end_set,
    input wire [         WAY_W-1:0] tr_chain_end_way,
    input wire                      co_snp_valid,
    input wire                      snp_state_write,
    input wire [               2:0] snp_state,
    input wire [       INDEX_W-1:0] snp_index,
    input wire                      tr_miss_valid,
    input wire [        LINE_W-1:0] tr_miss_line,
    input wire                      tr_miss_new,
    input wire                      victim_take,
    input wire [       INDEX_W-1:0] victim_index,
    input wire                      ca_miss_ack,
    input wire                      ca_vic_valid,
    input wire [               1:0] ca_hold_valid,
    input wire [       2*SET_W-1:0] ca_hold_set,
    input wire [       2*WAY_W-1:0] ca_hold_way,
    input wire [  NUM_WAYS_ALL-1:0] er_quarantine,
    input wire                      ca_qrt_valid,
    input wire [         SET_W-1:0] ca_qrt_set,
    input wire [         WAY_W-1:0] ca_qrt_way,
    input wire                      fill_done_valid,
    input wire [       INDEX_W-1:0] fill_done_index,
    input wire                      rdo_accept_valid,
    input wire [       INDEX_W-1:0] rdo_accept_index,
    input wire                      rdo_read_valid,
    input wire [       INDEX_W-1:0] rdo_read_index,
    input wire [               1:0] rdo_read_kind,
    input wire                      scrub_pin_set,
    input wire [       INDEX_W-1:0] scrub_pin_set_index,
    input wire                      scrub_pin_clear,
    input wire [       INDEX_W-1:0] scrub_pin_clear_index,
    input wire [NUM_WAYS_ALL*3-1:0] state_reg,
    input wire [NUM_WAYS_ALL*3-1:0] state_next,
    input wire [NUM_WAYS_ALL*3-1:0] way_state,
    input wire [  NUM_WAYS_ALL-1:0] chain_pin_reg,
    input wire [  NUM_WAYS_ALL-1:0] fill_pin_reg,
    input wire [  NUM_WAYS_ALL-1:0] scrub_pin_reg,
    input wire [  NUM_WAYS_ALL-1:0] snp_wait_reg,
    input wire [  NUM_WAYS_ALL-1:0] way_pinned,
    input wire [         TAG_W-1:0] tag_reg              [0:NUM_WAYS_ALL-1]
);

  localparam [2:0] WS_INV = 3'd0;
  localparam [2:0] WS_PEND = 3'd1;
  localparam [2:0] WS_VALID = 3'd2;
  localparam [2:0] WS_HELD = 3'd3;
  localparam [2:0] WS_SNOOPED = 3'd4;
  localparam [2:0] WS_REACQ = 3'd5;
  localparam [1:0] RK_VICTIM = 2'd0;
  localparam [1:0] RK_YIELD = 2'd2;
  localparam [NUM_WAYS_ALL-1:0] ONE_WAY = 1;

  // UPDATES OF THE CYCLE BEFORE
  // The tag stage applies an update in the cycle after the one it was produced in. A chain
  // end one cycle after a yield read-out of its way comes from the old chain and is dropped.
  wire [INDEX_W-1:0] end_index = {tr_chain_end_set, tr_chain_end_way};
  wire yield_read = rdo_read_valid && (rdo_read_kind == RK_YIELD);
  reg yield_read_reg;
  reg [INDEX_W-1:0] yield_index_reg;
  reg [NUM_WAYS_ALL-1:0] end_d;
  reg [NUM_WAYS_ALL-1:0] yield_read_d;
  reg [NUM_WAYS_ALL-1:0] read_d;
  reg [NUM_WAYS_ALL-1:0] fill_d;
  reg [NUM_WAYS_ALL-1:0] accept_d;
  reg [NUM_WAYS_ALL-1:0] scrub_set_d;
  reg [NUM_WAYS_ALL-1:0] scrub_clear_d;

  always @(posedge clk) begin
    yield_read_reg  <= rst_n && yield_read;
    yield_index_reg <= rdo_read_index;
    if (!rst_n) begin
      end_d         <= '0;
      yield_read_d  <= '0;
      read_d        <= '0;
      fill_d        <= '0;
      accept_d      <= '0;
      scrub_set_d   <= '0;
      scrub_clear_d <= '0;
    end else begin
      end_d <= (tr_chain_end_valid && !(yield_read_reg && (end_index == yield_index_reg)))
          ? (ONE_WAY << end_index) : '0;
      yield_read_d <= yield_read ? (ONE_WAY << rdo_read_index) : '0;
      read_d <= (rdo_read_valid && (rdo_read_kind != RK_VICTIM)) ? (ONE_WAY << rdo_read_index) : '0;
      fill_d <= fill_done_valid ? (ONE_WAY << fill_done_index) : '0;
      accept_d <= rdo_accept_valid ? (ONE_WAY << rdo_accept_index) : '0;
      scrub_set_d <= scrub_pin_set ? (ONE_WAY << scrub_pin_set_index) : '0;
      scrub_clear_d <= scrub_pin_clear ? (ONE_WAY << scrub_pin_clear_index) : '0;
    end
  end

  // PINS SEEN FROM OUTSIDE
  // The proof follows one symbolic way. Here every way has its own pins and line, kept
  // from the updates of the cycle before and the decisions of this cycle.
  reg [NUM_WAYS_ALL-1:0] chain_held_reg;
  reg [NUM_WAYS_ALL-1:0] fill_held_reg;
  reg [NUM_WAYS_ALL-1:0] scrub_held_reg;
  reg [NUM_WAYS_ALL-1:0] line_known_reg;
  reg [LINE_W-1:0] line_reg[0:NUM_WAYS_ALL-1];

  wire [NUM_WAYS_ALL-1:0] chain_pin_now = chain_held_reg & ~end_d & ~yield_read_d;
  wire [NUM_WAYS_ALL-1:0] fill_pin_now = fill_held_reg & ~fill_d;
  wire [NUM_WAYS_ALL-1:0] scrub_pin_now = (scrub_held_reg | scrub_set_d) & ~scrub_clear_d;
  wire [NUM_WAYS_ALL-1:0] pin_here = lk_pin ? (ONE_WAY << lk_pin_index) : '0;
  wire [NUM_WAYS_ALL-1:0] victim_here = victim_take ? (ONE_WAY << victim_index) : '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_held_reg <= '0;
      fill_held_reg  <= '0;
      scrub_held_reg <= '0;
      line_known_reg <= '0;
    end else begin
      chain_held_reg <= chain_pin_now | pin_here | victim_here;
      fill_held_reg  <= fill_pin_now | victim_here;
      scrub_held_reg <= scrub_pin_now;
      if (victim_take) begin
        line_known_reg[victim_index] <= 1'b1;
        line_reg[victim_index]       <= tr_miss_line;
      end
    end
  end

  // ONE WAY PER LINE
  reg lines_unique;
  integer way;
  integer other;
  always @(*) begin
    lines_unique = 1'b1;
    for (way = 0; way < NUM_WAYS_ALL; way = way + 1) begin
      for (
          other = way - (way % NUM_WAY); other < way - (way % NUM_WAY) + NUM_WAY; other = other + 1
      ) begin
        if ((other != way) && (state_reg[way*3+:3] != WS_INV) && (state_reg[other*3+:3] != WS_INV)
            && line_known_reg[way] && line_known_reg[other] && (line_reg[way] == line_reg[other])) begin
          lines_unique = 1'b0;
        end
      end
    end
  end

  // PROPERTIES
  // The simulator can see the random initial clock as a rising edge at time zero, before
  // the testbench has driven its inputs, so that edge is not checked.
  a_victim_no_fill_pin :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      victim_take |-> !fill_pin_now[victim_index]);

  a_victim_no_scrub_pin :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      victim_take |-> !scrub_pin_now[victim_index]
      && !(scrub_pin_set && (scrub_pin_set_index == victim_index)));

  a_victim_own_line :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      victim_take && chain_pin_now[victim_index] |->
      line_known_reg[victim_index] && (line_reg[victim_index] == tr_miss_line));

  a_victim_quarantine :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      victim_take && er_quarantine[victim_index] |->
      line_known_reg[victim_index] && (line_reg[victim_index] == tr_miss_line));

  // A snoop that takes or holds a way and a victim pick never name it in one cycle
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      victim_take && co_snp_valid && snp_state_write |-> snp_index != victim_index);

  // Only an INV, VALID or REACQ way is taken, whatever the pins of a HELD or SNOOPED way
  a_victim_not_held :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      victim_take |-> (way_state[victim_index*3+:3] == WS_INV)
      || (way_state[victim_index*3+:3] == WS_VALID) || (way_state[victim_index*3+:3] == WS_REACQ));

  // A way freed by a yield read-out goes to a new miss only after its record is applied
  a_freed_way_held_back :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      victim_take |-> !yield_read_d[victim_index]);

  // An allocated request in I3 keeps its way, unless it is the line's own REACQ way
  a_victim_not_on_lookup :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      victim_take && i3_alloc && (victim_index == {ca_lk_set, ca_lk_way}) |->
      way_state[victim_index*3+:3] == WS_REACQ);

  // No acknowledge follows another, and none for a miss shown for the first time
  a_ack_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      victim_take |-> !ca_miss_ack && !tr_miss_new);

  // A snoop on the way of an allocated I3 record counts its pin
  a_snoop_sees_new_pin :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      lk_pin && co_snp_valid && snp_state_write && (snp_index == lk_pin_index) |->
      snp_state == WS_HELD);

  a_one_arm_per_way :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ca_hold_valid == 2'b11 |->
      {ca_hold_set[0+:SET_W], ca_hold_way[0+:WAY_W]}
      != {ca_hold_set[SET_W+:SET_W], ca_hold_way[WAY_W+:WAY_W]});

  // No victim between a quarantine request and er_quarantine showing it
  wire [INDEX_W-1:0] qrt_index = {ca_qrt_set, ca_qrt_way};
  reg ack_reg;
  reg [INDEX_W-1:0] ack_index_reg;

  always @(posedge clk) begin
    ack_reg       <= rst_n && victim_take;
    ack_index_reg <= victim_index;
  end

  a_victim_not_quarantine_due :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ca_qrt_valid |-> !(victim_take && (victim_index == qrt_index))
      && !(ack_reg && (ack_index_reg == qrt_index)));

  // The old line of a picked way is read out exactly when the way was VALID
  reg victim_valid_reg;
  always @(posedge clk) begin
    victim_valid_reg <= way_state[victim_index*3+:3] == WS_VALID;
  end

  a_victim_line_out :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ca_miss_ack |-> ca_vic_valid == victim_valid_reg);

  a_pinned_flag :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (chain_pin_now | fill_pin_now | scrub_pin_now)
      == ((chain_pin_now | fill_pin_now | scrub_pin_now) & way_pinned));

  a_one_way :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) lines_unique);

  // LOOKUP RECORD
  // In I3 a hit names a way that holds the line, with the state of its register (a PEND
  // way under a snoop wait is reported HELD), and a miss means no way holds the line.
  reg [LINE_W-1:0] lk_line_d1;
  reg [LINE_W-1:0] lk_line_d2;
  always @(posedge clk) begin
    lk_line_d1 <= lk_line;
    lk_line_d2 <= lk_line_d1;
  end

  wire [INDEX_W-1:0] lk_index = {ca_lk_set, ca_lk_way};
  wire [2:0] lk_way_state = state_reg[lk_index*3+:3];
  reg lk_line_held;
  integer lw;
  always @(*) begin
    lk_line_held = 1'b0;
    for (lw = 0; lw < NUM_WAY; lw = lw + 1) begin
      if ((state_reg[{ca_lk_set, lw[WAY_W-1:0]}*3+:3] != WS_INV)
          && line_known_reg[{ca_lk_set, lw[WAY_W-1:0]}]
          && (line_reg[{ca_lk_set, lw[WAY_W-1:0]}] == lk_line_d2)) begin
        lk_line_held = 1'b1;
      end
    end
  end

  a_lookup_record_current :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      i3_valid |-> (ca_lk_set == lk_line_d2[SET_W-1:0])
      && (ca_lk_hit ? ((lk_way_state != WS_INV) && line_known_reg[lk_index]
      && (line_reg[lk_index] == lk_line_d2)
      && ((ca_lk_state == lk_way_state) || ((ca_lk_state == WS_HELD)
      && (lk_way_state == WS_PEND) && snp_wait_reg[lk_index]))) : !lk_line_held));

  // OWNERSHIP
  // VALID and HELD are the states that hold the line Unique. A take is a snoop that finds
  // no chain, an accepted read-out of a way that is not PEND, a snoop or yield read-out, or
  // a victim pick, each applied where it reaches the next state.
  reg     [NUM_WAYS_ALL-1:0] owned_now;
  reg     [NUM_WAYS_ALL-1:0] owned_after;
  reg     [NUM_WAYS_ALL-1:0] take;
  reg     [NUM_WAYS_ALL-1:0] taken_reg;
  reg     [NUM_WAYS_ALL-1:0] pend_ways;
  reg     [NUM_WAYS_ALL-1:0] inv_ways;
  reg                        states_legal;
  reg                        lines_match;
  integer                    e;
  always @(*) begin
    states_legal = 1'b1;
    lines_match  = 1'b1;
    for (e = 0; e < NUM_WAYS_ALL; e = e + 1) begin
      owned_now[e] = (state_reg[e*3+:3] == WS_VALID) || (state_reg[e*3+:3] == WS_HELD);
      owned_after[e] = (state_next[e*3+:3] == WS_VALID) || (state_next[e*3+:3] == WS_HELD);
      take[e] = (co_snp_valid && snp_state_write && (snp_state == WS_SNOOPED)
                 && (snp_index == e[INDEX_W-1:0]))
          || (accept_d[e] && (state_reg[e*3+:3] != WS_PEND)) || read_d[e] || victim_here[e];
      pend_ways[e] = state_reg[e*3+:3] == WS_PEND;
      inv_ways[e] = state_reg[e*3+:3] == WS_INV;
      states_legal = states_legal && (state_reg[e*3+:3] <= WS_REACQ);
      if ((state_reg[e*3+:3] != WS_INV) && !(line_known_reg[e]
          && (line_reg[e] == {tag_reg[e], e[INDEX_W-1:WAY_W]}))) begin
        lines_match = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg <= '0;
    end else begin
      taken_reg <= (taken_reg & ~fill_d) | take;
    end
  end

  a_owned_by_fill :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (owned_after & ~owned_now & ~fill_d) == '0);

  a_take_ends_ownership :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (take & owned_after) == '0);

  a_taken_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (taken_reg & owned_now) == '0);

  a_pinned_keeps_ownership :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (owned_now & ~owned_after & (chain_pin_now | scrub_pin_now) & ~accept_d) == '0);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) states_legal);

  // INVARIANTS OF THE INDUCTION
  a_pin_shadows :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (chain_held_reg == chain_pin_reg) && (fill_held_reg == fill_pin_reg)
      && (scrub_held_reg == scrub_pin_reg));

  a_line_shadow :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) lines_match);

  a_fill_pin_pend :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) fill_held_reg == pend_ways);

  a_scrub_pin_owned :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (scrub_held_reg & ~owned_now) == '0);

  a_pin_not_on_empty_way :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (chain_held_reg & inv_ways) == '0);

  // ASSUMPTIONS OF THE PROOF
  reg     line_present;
  integer w;
  always @(*) begin
    line_present = 1'b0;
    for (w = 0; w < NUM_WAY; w = w + 1) begin
      if ((state_reg[{tr_miss_line[SET_W-1:0], w[WAY_W-1:0]}*3+:3] != WS_INV)
          && (state_reg[{tr_miss_line[SET_W-1:0], w[WAY_W-1:0]}*3+:3] != WS_REACQ)
          && line_known_reg[{tr_miss_line[SET_W-1:0], w[WAY_W-1:0]}]
          && (line_reg[{tr_miss_line[SET_W-1:0], w[WAY_W-1:0]}] == tr_miss_line)) begin
        line_present = 1'b1;
      end
    end
  end

  a_scrub_pin_order :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !(scrub_pin_set && scrub_pin_clear && (scrub_pin_set_index == scrub_pin_clear_index)));

  a_fill_pend :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fill_done_valid |-> state_reg[fill_done_index*3+:3] == WS_PEND);

  // The tracker may still show a miss in the cycle after its acknowledge, which the cache
  // ignores.
  reg [LINE_W-1:0] ack_line_reg;
  always @(posedge clk) begin
    ack_line_reg <= tr_miss_line;
  end

  a_miss_line_absent :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !(tr_miss_valid && line_present && !(ack_reg && (ack_line_reg == tr_miss_line))));

endmodule

bind rfa_cache_tags rfa_cache_tags_formal_sva #(
    .NUM_SET(NUM_SET),
    .NUM_WAY(NUM_WAY)
) u_rfa_cache_tags_formal_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lk_line              (lk_line),
    .ca_lk_hit            (ca_lk_hit),
    .ca_lk_set            (ca_lk_set),
    .ca_lk_way            (ca_lk_way),
    .ca_lk_state          (ca_lk_state),
    .i3_valid             (i3_valid),
    .i3_alloc             (i3_alloc),
    .lk_pin               (lk_pin),
    .lk_pin_index         (lk_pin_index),
    .tr_chain_end_valid   (tr_chain_end_valid),
    .tr_chain_end_set     (tr_chain_end_set),
    .tr_chain_end_way     (tr_chain_end_way),
    .co_snp_valid         (co_snp_valid),
    .snp_state_write      (snp_state_write),
    .snp_state            (snp_state),
    .snp_index            (snp_index),
    .tr_miss_valid        (tr_miss_valid),
    .tr_miss_line         (tr_miss_line),
    .tr_miss_new          (tr_miss_new),
    .victim_take          (victim_take),
    .victim_index         (victim_index),
    .ca_miss_ack          (ca_miss_ack),
    .ca_vic_valid         (ca_vic_valid),
    .ca_hold_valid        (ca_hold_valid),
    .ca_hold_set          (ca_hold_set),
    .ca_hold_way          (ca_hold_way),
    .er_quarantine        (er_quarantine),
    .ca_qrt_valid         (ca_qrt_valid),
    .ca_qrt_set           (ca_qrt_set),
    .ca_qrt_way           (ca_qrt_way),
    .fill_done_valid      (fill_done_valid),
    .fill_done_index      (fill_done_index),
    .rdo_accept_valid     (rdo_accept_valid),
    .rdo_accept_index     (rdo_accept_index),
    .rdo_read_valid       (rdo_read_valid),
    .rdo_read_index       (rdo_read_index),
    .rdo_read_kind        (rdo_read_kind),
    .scrub_pin_set        (scrub_pin_set),
    .scrub_pin_set_index  (scrub_pin_set_index),
    .scrub_pin_clear      (scrub_pin_clear),
    .scrub_pin_clear_index(scrub_pin_clear_index),
    .state_reg            (state_reg),
    .state_next           (state_next),
    .way_state            (way_state),
    .chain_pin_reg        (chain_pin_reg),
    .fill_pin_reg         (fill_pin_reg),
    .scrub_pin_reg        (scrub_pin_reg),
    .snp_wait_reg         (snp_wait_reg),
    .way_pinned           (way_pinned),
    .tag_reg              (tag_reg)
);
