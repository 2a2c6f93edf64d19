// Simulation twin of the rfa_cache_tags proof: pinned ways are never victims and a line
// sits in at most one way.
module rfa_cache_tags_formal_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         lk_valid,
    input wire [ 45:0] lk_line,
    input wire         lk_alloc,
    input wire         ca_lk_hit,
    input wire [  1:0] ca_lk_way,
    input wire         tr_chain_end_valid,
    input wire [  5:0] tr_chain_end_set,
    input wire [  1:0] tr_chain_end_way,
    input wire         tr_miss_valid,
    input wire [ 45:0] tr_miss_line,
    input wire         ca_miss_ack,
    input wire [  1:0] ca_miss_way,
    input wire [255:0] er_quarantine,
    input wire         fill_done_valid,
    input wire [  7:0] fill_done_index,
    input wire         rdo_read_valid,
    input wire [  7:0] rdo_read_index,
    input wire [  1:0] rdo_read_kind,
    input wire         scrub_pin_set,
    input wire [  7:0] scrub_pin_set_index,
    input wire         scrub_pin_clear,
    input wire [  7:0] scrub_pin_clear_index,
    input wire [767:0] state_reg,
    input wire [255:0] way_pinned
);

  localparam [2:0] WS_INV = 3'd0;
  localparam [2:0] WS_PEND = 3'd1;
  localparam [2:0] WS_REACQ = 3'd5;
  localparam [1:0] RK_YIELD = 2'd2;
  localparam integer NUM_WAYS_ALL = 256;

  // PINS SEEN FROM OUTSIDE
  // The proof follows one symbolic way. Here every way has its own pins and line, kept
  // from the lookups, misses and pipeline updates alone.
  reg [NUM_WAYS_ALL-1:0] chain_held_reg;
  reg [NUM_WAYS_ALL-1:0] fill_held_reg;
  reg [NUM_WAYS_ALL-1:0] scrub_held_reg;
  reg [NUM_WAYS_ALL-1:0] line_known_reg;
  reg [45:0] line_reg[0:NUM_WAYS_ALL-1];

  wire [7:0] lk_index = {lk_line[5:0], ca_lk_way};
  wire [7:0] miss_index = {tr_miss_line[5:0], ca_miss_way};
  wire [7:0] end_index = {tr_chain_end_set, tr_chain_end_way};
  wire lk_pin = lk_valid && lk_alloc && ca_lk_hit;
  wire yield_read = rdo_read_valid && (rdo_read_kind == RK_YIELD);

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_held_reg <= '0;
      fill_held_reg  <= '0;
      scrub_held_reg <= '0;
      line_known_reg <= '0;
    end else begin
      if (tr_chain_end_valid) chain_held_reg[end_index] <= 1'b0;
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
  wire [NUM_WAYS_ALL-1:0] chain_drop = (tr_chain_end_valid ? (256'd1 << end_index) : '0)
      | (yield_read ? (256'd1 << rdo_read_index) : '0);
  wire [NUM_WAYS_ALL-1:0] fill_drop = fill_done_valid ? (256'd1 << fill_done_index) : '0;
  wire [NUM_WAYS_ALL-1:0] scrub_drop = scrub_pin_clear ? (256'd1 << scrub_pin_clear_index) : '0;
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
      for (other = (way & ~3); other < (way & ~3) + 4; other = other + 1) begin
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

  a_hit_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      lk_pin && ca_miss_ack && (lk_index == miss_index) |-> lk_line == tr_miss_line);

  a_pinned_flag :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (chain_held_reg | fill_held_reg | scrub_held_reg) == ((chain_held_reg | fill_held_reg | scrub_held_reg) & way_pinned));

  a_one_way :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) lines_unique);

  // ASSUMPTIONS OF THE PROOF
  reg     line_present;
  integer w;
  always @(*) begin
    line_present = 1'b0;
    for (w = 0; w < 4; w = w + 1) begin
      if ((state_reg[{tr_miss_line[5:0], w[1:0]}*3+:3] != WS_INV)
          && (state_reg[{tr_miss_line[5:0], w[1:0]}*3+:3] != WS_REACQ)
          && line_known_reg[{tr_miss_line[5:0], w[1:0]}]
          && (line_reg[{tr_miss_line[5:0], w[1:0]}] == tr_miss_line)) begin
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

bind rfa_cache_tags rfa_cache_tags_formal_sva u_rfa_cache_tags_formal_sva (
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
    .tr_miss_valid        (tr_miss_valid),
    .tr_miss_line         (tr_miss_line),
    .ca_miss_ack          (ca_miss_ack),
    .ca_miss_way          (ca_miss_way),
    .er_quarantine        (er_quarantine),
    .fill_done_valid      (fill_done_valid),
    .fill_done_index      (fill_done_index),
    .rdo_read_valid       (rdo_read_valid),
    .rdo_read_index       (rdo_read_index),
    .rdo_read_kind        (rdo_read_kind),
    .scrub_pin_set        (scrub_pin_set),
    .scrub_pin_set_index  (scrub_pin_set_index),
    .scrub_pin_clear      (scrub_pin_clear),
    .scrub_pin_clear_index(scrub_pin_clear_index),
    .state_reg            (state_reg),
    .way_pinned           (way_pinned)
);
