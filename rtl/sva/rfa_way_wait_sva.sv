// Progress of tracker chains that wait for a way of their set.
`include "rfa_widths.vh"
module rfa_way_wait_sva #(
    parameter integer NUM_CHAIN = `RFA_NUM_TRK,
    parameter integer NUM_WAYS_ALL = `RFA_NUM_SET * `RFA_NUM_WAY,
    parameter integer CHAIN_W = $clog2(NUM_CHAIN),
    parameter integer INDEX_W = `RFA_SET_W + `RFA_WAY_W
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [           NUM_CHAIN-1:0] ch_valid_reg,
    input wire [         2*NUM_CHAIN-1:0] ch_state_reg,
    input wire [           NUM_CHAIN-1:0] ch_head_valid_reg,
    input wire [           NUM_CHAIN-1:0] ch_has_way_reg,
    input wire [NUM_CHAIN*`RFA_SET_W-1:0] ch_set_reg,
    input wire [NUM_CHAIN*`RFA_WAY_W-1:0] ch_way_reg,
    input wire [         2*NUM_CHAIN-1:0] ch_hold_reg,
    input wire [      3*NUM_WAYS_ALL-1:0] way_state,
    input wire [        NUM_WAYS_ALL-1:0] chain_pin,
    input wire                            last_valid_reg,
    input wire [             CHAIN_W-1:0] last_chain_reg,
    input wire                            ca_miss_ack,
    input wire [          `RFA_SET_W-1:0] ca_miss_set,
    input wire                            rdo_read_valid,
    input wire [             INDEX_W-1:0] rdo_read_index,
    input wire [                     1:0] rdo_read_kind,
    input wire [        NUM_WAYS_ALL-1:0] way_yield,
    input wire                            tr_press_valid,
    input wire [          `RFA_SET_W-1:0] tr_press_set,
    input wire [          `RFA_WAY_W-1:0] tr_press_way,
    input wire                            is_valid,
    input wire [          `RFA_SET_W-1:0] is_set,
    input wire [          `RFA_WAY_W-1:0] is_way,
    input wire                            tr_hold_done_valid,
    input wire [          `RFA_SET_W-1:0] tr_hold_done_set,
    input wire [          `RFA_WAY_W-1:0] tr_hold_done_way
);

  localparam integer SET_W = `RFA_SET_W;
  localparam [1:0] LS_NEED = 2'd3;
  localparam [1:0] RK_YIELD = 2'd2;

  // A waiting chain loses a way only to a chain with an older head, at most once for each
  // entry older than its own head, or to the re-acquire of a way that was kept REACQ before
  // it began to wait, at most once per way. One more can be picked in the cycle before the
  // wait begins.
  localparam integer AHEAD_LIMIT = NUM_CHAIN + `RFA_NUM_WAY;
  localparam integer COUNT_W = $clog2(AHEAD_LIMIT + 2);

  // WAYS HANDED OUT AHEAD OF EACH WAITING CHAIN
  // The acknowledge names the miss shown in the cycle before it.
  wire                    miss_ack = ca_miss_ack && last_valid_reg;
  reg     [NUM_CHAIN-1:0] waiting;
  reg     [  COUNT_W-1:0] ahead_reg                                [0:NUM_CHAIN-1];
  reg     [  COUNT_W-1:0] most_ahead;
  integer                 c;

  always @(*) begin
    most_ahead = '0;
    for (c = 0; c < NUM_CHAIN; c = c + 1) begin
      waiting[c] = ch_valid_reg[c] && (ch_state_reg[2*c+:2] == LS_NEED) && ch_head_valid_reg[c]
          && !ch_has_way_reg[c];
      if (ahead_reg[c] > most_ahead) most_ahead = ahead_reg[c];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CHAIN; c = c + 1) ahead_reg[c] <= '0;
    end else begin
      for (c = 0; c < NUM_CHAIN; c = c + 1) begin
        if (!waiting[c]) begin
          ahead_reg[c] <= '0;
        end else if (miss_ack && (last_chain_reg != c[CHAIN_W-1:0])
                     && (ca_miss_set == ch_set_reg[c*SET_W+:SET_W]) && (ahead_reg[c] != '1)) begin
          ahead_reg[c] <= ahead_reg[c] + 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  a_way_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(most_ahead) <= AHEAD_LIMIT);

  // CHAINS THAT MAY ISSUE HOLD THEIR LINE
  // A chain that holds its line with no hold or a running budget may issue, so its way must
  // be VALID or HELD. A new chain takes its line state from a lookup record one cycle older
  // than its entry, and this checks that no change to the way was lost on the way.
  localparam [1:0] LS_READY = 2'd0;
  localparam [1:0] HOLD_NONE = 2'd0;
  localparam [1:0] HOLD_RUN = 2'd2;
  localparam [2:0] WS_VALID = 3'd2;
  localparam [2:0] WS_HELD = 3'd3;

  reg [NUM_CHAIN-1:0] may_issue_off_line;
  reg [  INDEX_W-1:0] chain_index;
  reg [          2:0] chain_way_state;

  always @(*) begin
    for (c = 0; c < NUM_CHAIN; c = c + 1) begin
      chain_index = {ch_set_reg[c*SET_W+:SET_W], ch_way_reg[c*`RFA_WAY_W+:`RFA_WAY_W]};
      chain_way_state = way_state[chain_index*3+:3];
      may_issue_off_line[c] = ch_valid_reg[c] && ch_has_way_reg[c]
          && (ch_state_reg[2*c+:2] == LS_READY)
          && ((ch_hold_reg[2*c+:2] == HOLD_NONE) || (ch_hold_reg[2*c+:2] == HOLD_RUN))
          && (chain_way_state != WS_VALID) && (chain_way_state != WS_HELD);
    end
  end

  a_ready_chain_owns_way :
  assert property (@(posedge clk) disable iff (!rst_n) may_issue_off_line == '0);

  // PINNED WAYS HAVE A CHAIN
  // A chain pin with no chain naming its way is lost capacity, and a set that loses every
  // way hangs. The pin outlives its chain by two cycles after a chain end (sent one cycle
  // after the end, applied as an update record in the next) and by one after a miss
  // acknowledge, so a third such cycle in a row is an error.
  localparam integer UNOWNED_LIMIT = 3;

  reg     [NUM_WAYS_ALL-1:0] way_owned;
  reg     [             1:0] unowned_reg[0:NUM_WAYS_ALL-1];
  reg                        pin_orphan;
  integer                    w;

  always @(*) begin
    way_owned = '0;
    for (c = 0; c < NUM_CHAIN; c = c + 1) begin
      if (ch_valid_reg[c] && ch_has_way_reg[c]) begin
        way_owned[{ch_set_reg[c*SET_W+:SET_W], ch_way_reg[c*`RFA_WAY_W+:`RFA_WAY_W]}] = 1'b1;
      end
    end
    pin_orphan = 1'b0;
    for (w = 0; w < NUM_WAYS_ALL; w = w + 1) begin
      if (int'(unowned_reg[w]) >= UNOWNED_LIMIT) pin_orphan = 1'b1;
    end
  end

  always @(posedge clk) begin
    for (w = 0; w < NUM_WAYS_ALL; w = w + 1) begin
      if (!rst_n || !chain_pin[w] || way_owned[w]) begin
        unowned_reg[w] <= 2'd0;
      end else if (unowned_reg[w] != 2'd3) begin
        unowned_reg[w] <= unowned_reg[w] + 2'd1;
      end
    end
  end

  a_pinned_way_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !pin_orphan);

  // MESSAGES AFTER A YIELD READ-OUT
  // The old chain still names a yielded way in the cycle after the read-out. No message of
  // the tracker may name that way then, apart from the chain end that the tag stage drops.
  // A hold done would come from a hold request matched in that cycle, up to three cycles on.
  localparam integer DONE_WINDOW = 3;

  reg     [DONE_WINDOW-1:0] yield_read_reg;
  reg     [    INDEX_W-1:0] yield_index_reg[0:DONE_WINDOW-1];
  reg                       done_stale;
  integer                   k;

  always @(posedge clk) begin
    if (!rst_n) begin
      yield_read_reg <= '0;
    end else begin
      yield_read_reg <= {
        yield_read_reg[DONE_WINDOW-2:0], rdo_read_valid && (rdo_read_kind == RK_YIELD)
      };
    end
    yield_index_reg[0] <= rdo_read_index;
    for (k = 1; k < DONE_WINDOW; k = k + 1) yield_index_reg[k] <= yield_index_reg[k-1];
  end

  always @(*) begin
    done_stale = 1'b0;
    for (k = 0; k < DONE_WINDOW; k = k + 1) begin
      if (yield_read_reg[k] && ({tr_hold_done_set, tr_hold_done_way} == yield_index_reg[k])) begin
        done_stale = 1'b1;
      end
    end
  end

  a_press_after_yield_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_press_valid && yield_read_reg[0] |-> ({tr_press_set, tr_press_way} != yield_index_reg[0]));

  a_issue_after_yield_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_valid && yield_read_reg[0] |-> ({is_set, is_way} != yield_index_reg[0]));

  a_done_after_yield_read :
  assert property (@(posedge clk) disable iff (!rst_n) tr_hold_done_valid |-> !done_stale);

  // CORNERS
  c_snoop_frees_way :
  cover property (@(posedge clk) disable iff (!rst_n)
      rdo_read_valid && (rdo_read_kind == RK_YIELD) && !way_yield[rdo_read_index]);

  c_way_wait_behind_others :
  cover property (@(posedge clk) disable iff (!rst_n) int'(most_ahead) >= `RFA_NUM_WAY);

endmodule

bind rfa_top rfa_way_wait_sva u_rfa_way_wait_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ch_valid_reg      (u_tracker.u_chain.ch_valid_reg),
    .ch_state_reg      (u_tracker.u_chain.ch_state_reg),
    .ch_head_valid_reg (u_tracker.u_chain.ch_head_valid_reg),
    .ch_has_way_reg    (u_tracker.u_chain.ch_has_way_reg),
    .ch_set_reg        (u_tracker.u_chain.ch_set_reg),
    .ch_way_reg        (u_tracker.u_chain.ch_way_reg),
    .ch_hold_reg       (u_tracker.u_chain.ch_hold_reg),
    .way_state         (u_cache.u_tags.state_reg),
    .chain_pin         (u_cache.u_tags.chain_pin_reg),
    .last_valid_reg    (u_tracker.u_chain.u_ask.last_valid_reg),
    .last_chain_reg    (u_tracker.u_chain.u_ask.last_chain_reg),
    .ca_miss_ack       (ca_miss_ack),
    .ca_miss_set       (ca_miss_set),
    .rdo_read_valid    (u_cache.u_tags.rdo_read_valid),
    .rdo_read_index    (u_cache.u_tags.rdo_read_index),
    .rdo_read_kind     (u_cache.u_tags.rdo_read_kind),
    .way_yield         (u_cache.u_tags.yield_reg),
    .tr_press_valid    (tr_press_valid),
    .tr_press_set      (tr_press_set),
    .tr_press_way      (tr_press_way),
    .is_valid          (is_valid),
    .is_set            (is_set),
    .is_way            (is_way),
    .tr_hold_done_valid(tr_hold_done_valid),
    .tr_hold_done_set  (tr_hold_done_set),
    .tr_hold_done_way  (tr_hold_done_way)
);
