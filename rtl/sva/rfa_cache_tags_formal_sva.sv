// Simulation twin of the rfa_cache_tags proof: ownership, victim picks and pins.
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
    input wire                      lk_valid,
    input wire [        LINE_W-1:0] lk_line,
    input wire                      lk_alloc,
    input wire                      ca_lk_hit,
    input wire [         WAY_W-1:0] ca_lk_way,
    input wire                      tr_chain_end_valid,
    input wire [         SET_W-1:0] tr_chain_end_set,
    input wire [         WAY_W-1:0] tr_chain_end_way,
    input wire                      co_snp_valid,
    input wire [               2:0] ca_snp_kind,
    input wire [         SET_W-1:0] ca_snp_set,
    input wire [         WAY_W-1:0] ca_snp_way,
    input wire                      tr_miss_valid,
    input wire [        LINE_W-1:0] tr_miss_line,
    input wire                      ca_miss_ack,
    input wire [         WAY_W-1:0] ca_miss_way,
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
    input wire [  NUM_WAYS_ALL-1:0] chain_pin_reg,
    input wire [  NUM_WAYS_ALL-1:0] fill_pin_reg,
    input wire [  NUM_WAYS_ALL-1:0] scrub_pin_reg,
    input wire [  NUM_WAYS_ALL-1:0] way_pinned,
    input wire [         TAG_W-1:0] tag_reg              [0:NUM_WAYS_ALL-1]
);

  localparam [2:0] WS_INV = 3'd0;
  localparam [2:0] WS_PEND = 3'd1;
  localparam [2:0] WS_REACQ = 3'd5;
  localparam [1:0] RK_YIELD = 2'd2;
  localparam [2:0] WS_VALID = 3'd2;
  localparam [2:0] WS_HELD = 3'd3;
  localparam [2:0] SK_IDLE = 3'd1;
  localparam [2:0] SK_CHAIN = 3'd2;
  localparam [1:0] RK_VICTIM = 2'd0;

  // PINS SEEN FROM OUTSIDE
  // The proof follows one symbolic way. Here every way has its own pins and line, kept
  // from the lookups, misses and pipeline updates alone.
  reg [NUM_WAYS_ALL-1:0] chain_held_reg;
  reg [NUM_WAYS_ALL-1:0] fill_held_reg;
  reg [NUM_WAYS_ALL-1:0] scrub_held_reg;
  reg [NUM_WAYS_ALL-1:0] line_known_reg;
  reg [LINE_W-1:0] line_reg[0:NUM_WAYS_ALL-1];

  wire [INDEX_W-1:0] lk_index = {lk_line[SET_W-1:0], ca_lk_way};
  wire [INDEX_W-1:0] miss_index = {tr_miss_line[SET_W-1:0], ca_miss_way};
  wire [INDEX_W-1:0] end_index = {tr_chain_end_set, tr_chain_end_way};
  wire lk_pin = lk_valid && lk_alloc && ca_lk_hit;
  wire yield_read = rdo_read_valid && (rdo_read_kind == RK_YIELD);

  // A chain end on the way of last cycle's yield read-out comes from the old chain and
  // leaves the pin alone.
  reg yield_read_reg;
  reg [INDEX_W-1:0] yield_index_reg;
  wire end_valid = tr_chain_end_valid && !(yield_read_reg && (end_index == yield_index_reg));

  always @(posedge clk) begin
    yield_read_reg  <= rst_n && yield_read;
    yield_index_reg <= rdo_read_index;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_held_reg <= '0;
      fill_held_reg  <= '0;
      scrub_held_reg <= '0;
      line_known_reg <= '0;
    end else begin
      if (end_valid) chain_held_reg[end_index] <= 1'b0;
      if (yield_read) chain_held_reg[rdo_read_index] <= 1'b0;
      if (lk_pin) chain_held_reg[lk_index] <= 1'b1;
      if (fill_done_valid) fill_held_reg[fill_done_index] <= 1'b0;
      if (scrub_pin_set) scrub_held_reg[scrub_pin_set_index] <= 1'b1;
      if (scrub_pin_clear) scrub_held_reg[scrub_pin_clear_index] <= 1'b0;
      if (ca_miss_ack) begin
        chain_held_reg[miss_index] <= 1'b1;
        fill_held_reg[miss_index]  <= 1'b1;
        line_known_reg[miss_index] <= 1'b1;
        line_reg[miss_index]       <= tr_miss_line;
      end
    end
  end

  // Pins dropped in this cycle are gone before the victim pick of the same cycle.
  localparam [NUM_WAYS_ALL-1:0] ONE_WAY = 1;
  wire [NUM_WAYS_ALL-1:0] chain_drop = (end_valid ? (ONE_WAY << end_index) : '0)
      | (yield_read ? (ONE_WAY << rdo_read_index) : '0);
  wire [NUM_WAYS_ALL-1:0] fill_drop = fill_done_valid ? (ONE_WAY << fill_done_index) : '0;
  wire [NUM_WAYS_ALL-1:0] scrub_drop = scrub_pin_clear ? (ONE_WAY << scrub_pin_clear_index) : '0;
  wire [NUM_WAYS_ALL-1:0] chain_pin_now = chain_held_reg & ~chain_drop;
  wire [NUM_WAYS_ALL-1:0] fill_pin_now = fill_held_reg & ~fill_drop;
  wire [NUM_WAYS_ALL-1:0] scrub_pin_now = scrub_held_reg & ~scrub_drop;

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
      ca_miss_ack |-> !fill_pin_now[miss_index]);

  a_victim_no_scrub_pin :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ca_miss_ack |-> !scrub_pin_now[miss_index]);

  a_victim_own_line :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ca_miss_ack && chain_pin_now[miss_index] |->
      line_known_reg[miss_index] && (line_reg[miss_index] == tr_miss_line));

  a_victim_quarantine :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ca_miss_ack && er_quarantine[miss_index] |->
      line_known_reg[miss_index] && (line_reg[miss_index] == tr_miss_line));

  // A snoop that takes or holds a way and a victim pick never name it in one cycle
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ca_miss_ack && co_snp_valid && ((ca_snp_kind == SK_IDLE) || (ca_snp_kind == SK_CHAIN)) |->
      {ca_snp_set, ca_snp_way} != miss_index);

  // Only an INV, VALID or REACQ way is taken, whatever the pins of a HELD or SNOOPED way
  a_victim_not_held :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ca_miss_ack |-> (state_reg[miss_index*3+:3] == WS_INV)
      || (state_reg[miss_index*3+:3] == WS_VALID) || (state_reg[miss_index*3+:3] == WS_REACQ));

  // A way freed by a yield read-out goes to a new miss no earlier than the LOST event
  a_freed_way_held_back :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ca_miss_ack && yield_read |-> miss_index != rdo_read_index);

  // No victim between a quarantine request and er_quarantine showing it
  wire [INDEX_W-1:0] qrt_index = {ca_qrt_set, ca_qrt_way};
  reg ack_reg;
  reg [INDEX_W-1:0] ack_index_reg;

  always @(posedge clk) begin
    ack_reg       <= rst_n && ca_miss_ack;
    ack_index_reg <= miss_index;
  end

  a_victim_not_quarantine_due :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ca_qrt_valid |-> !(ca_miss_ack && (miss_index == qrt_index))
      && !(ack_reg && (ack_index_reg == qrt_index)));

  a_hit_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      lk_pin && ca_miss_ack && (lk_index == miss_index) |-> lk_line == tr_miss_line);

  a_pinned_flag :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (chain_held_reg | fill_held_reg | scrub_held_reg) == ((chain_held_reg | fill_held_reg | scrub_held_reg) & way_pinned));

  a_one_way :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) lines_unique);

  // OWNERSHIP
  // VALID and HELD are the states that hold the line Unique. A take is a snoop that finds
  // no chain, an accepted read-out of a way that is not PEND, a snoop or yield read-out, or
  // a victim pick.
  reg     [NUM_WAYS_ALL-1:0] owned_now;
  reg     [NUM_WAYS_ALL-1:0] owned_after;
  reg     [NUM_WAYS_ALL-1:0] take;
  reg     [NUM_WAYS_ALL-1:0] accept;
  reg     [NUM_WAYS_ALL-1:0] fill;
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
      accept[e] = rdo_accept_valid && (rdo_accept_index == e[INDEX_W-1:0]);
      fill[e] = fill_done_valid && (fill_done_index == e[INDEX_W-1:0]);
      take[e] = (co_snp_valid && (ca_snp_kind == SK_IDLE) && ({ca_snp_set, ca_snp_way} == e[INDEX_W-1:0]))
          || (accept[e] && (state_reg[e*3+:3] != WS_PEND))
          || (rdo_read_valid && (rdo_read_kind != RK_VICTIM) && (rdo_read_index == e[INDEX_W-1:0]))
          || (ca_miss_ack && (miss_index == e[INDEX_W-1:0]));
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
      taken_reg <= (taken_reg & ~fill) | take;
    end
  end

  a_owned_by_fill :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (owned_after & ~owned_now & ~fill) == '0);

  a_take_ends_ownership :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (take & owned_after) == '0);

  a_taken_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (taken_reg & owned_now) == '0);

  a_pinned_keeps_ownership :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (owned_now & ~owned_after & (chain_pin_now | scrub_pin_now) & ~accept) == '0);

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

  a_chain_pin_line :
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

  a_miss_line_absent :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(tr_miss_valid && line_present));

endmodule

bind rfa_cache_tags rfa_cache_tags_formal_sva #(
    .NUM_SET(NUM_SET),
    .NUM_WAY(NUM_WAY)
) u_rfa_cache_tags_formal_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lk_valid             (lk_valid),
    .lk_line              (lk_line),
    .lk_alloc             (lk_alloc),
    .ca_lk_hit            (ca_lk_hit),
    .ca_lk_way            (ca_lk_way),
    .tr_chain_end_valid   (tr_chain_end_valid),
    .tr_chain_end_set     (tr_chain_end_set),
    .tr_chain_end_way     (tr_chain_end_way),
    .co_snp_valid         (co_snp_valid),
    .ca_snp_kind          (ca_snp_kind),
    .ca_snp_set           (ca_snp_set),
    .ca_snp_way           (ca_snp_way),
    .tr_miss_valid        (tr_miss_valid),
    .tr_miss_line         (tr_miss_line),
    .ca_miss_ack          (ca_miss_ack),
    .ca_miss_way          (ca_miss_way),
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
    .chain_pin_reg        (chain_pin_reg),
    .fill_pin_reg         (fill_pin_reg),
    .scrub_pin_reg        (scrub_pin_reg),
    .way_pinned           (way_pinned),
    .tag_reg              (tag_reg)
);
