// Assertions for rfa_tracker.
`include "rfa_widths.vh"

module rfa_tracker_sva #(
    parameter integer NUM_ENTRY = 64,
    parameter integer ENTRY_W   = 6
) (
    input wire clk,
    input wire rst_n,
    input wire lk_valid,
    input wire lk_admit,
    input wire tr_alloc_ok,
    input wire tr_alloc_two_ok,
    input wire al_valid,
    input wire [ENTRY_W-1:0] alloc_entry,
    input wire [NUM_ENTRY-1:0] en_valid,
    input wire [NUM_ENTRY-1:0] en_head,
    input wire [NUM_ENTRY-1:0] en_queued,
    input wire [NUM_ENTRY-1:0] en_tail,
    input wire [NUM_ENTRY-1:0] cam_hit,
    input wire [NUM_ENTRY-1:0] issue_request,
    input wire [NUM_ENTRY-1:0] issue_grant,
    input wire [NUM_ENTRY-1:0] miss_grant,
    input wire is_valid,
    input wire op_valid,
    input wire rs_free_valid,
    input wire [ENTRY_W-1:0] rs_free_entry,
    input wire tr_miss_valid,
    input wire [`RFA_LINE_W-1:0] tr_miss_line,
    input wire tr_miss_new,
    input wire [ENTRY_W-1:0] miss_chain,
    input wire last_valid,
    input wire [ENTRY_W-1:0] last_chain,
    input wire ca_miss_ack,
    input wire tr_tret_valid,
    input wire [ENTRY_W-1:0] tr_tret_entry,
    input wire [`RFA_RID_W-1:0] tr_tret_rid,
    input wire [`RFA_SEQ_W-1:0] tr_tret_seq,
    input wire [`RFA_POOL_W-1:0] tr_tret_pool,
    input wire rs_tret_ready,
    input wire [`RFA_VALUE_W/`RFA_GRAN_W-1:0] is_skip_read,
    input wire [`RFA_SIZE_W-1:0] is_size,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2:0] ca_ev_valid,  // only the LOST channel is checked
    input wire [3*`RFA_SET_W-1:0] ca_ev_set,
    input wire [3*`RFA_WAY_W-1:0] ca_ev_way,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire ca_ev_lost_yield,
    input wire tr_chain_end_valid,
    input wire [`RFA_SET_W+`RFA_WAY_W-1:0] chain_end_index,
    input wire [NUM_ENTRY-1:0] end_pick,
    input wire [NUM_ENTRY-1:0] end_candidate,
    input wire [ENTRY_W-1:0] end_last,
    input wire [NUM_ENTRY-1:0] ch_done_req,
    input wire [NUM_ENTRY-1:0] hold_direct,
    input wire [`RFA_SET_W+`RFA_WAY_W-1:0] co_hold_index,
    input wire tr_hold_done_valid,
    input wire [`RFA_SET_W+`RFA_WAY_W-1:0] hold_done_index,
    input wire tr_press_valid,
    input wire [NUM_ENTRY-1:0] ch_valid,
    input wire [NUM_ENTRY-1:0] ch_has_way,
    input wire [NUM_ENTRY-1:0] ch_head_valid,
    input wire [2*NUM_ENTRY-1:0] ch_state,
    input wire [NUM_ENTRY*`RFA_SET_W-1:0] ch_set,
    input wire [NUM_ENTRY*`RFA_WAY_W-1:0] ch_way,

    // CHAIN INTEGRITY
    input wire                                     pick_valid,
    input wire [                      ENTRY_W-1:0] pick_entry,
    input wire [                    NUM_ENTRY-1:0] en_tret,
    input wire [                    NUM_ENTRY-1:0] en_tret_next,
    input wire [            NUM_ENTRY*ENTRY_W-1:0] en_chain,
    input wire [            NUM_ENTRY*ENTRY_W-1:0] en_next,
    input wire [        NUM_ENTRY*`RFA_LINE_W-1:0] ch_line,
    input wire [            NUM_ENTRY*ENTRY_W-1:0] ch_tail,
    input wire [NUM_ENTRY*$clog2(NUM_ENTRY+1)-1:0] ch_live,
    input wire [NUM_ENTRY*$clog2(NUM_ENTRY+1)-1:0] ch_queued,
    input wire                                     i2_valid,
    input wire                                     i2_hit,
    input wire [                      ENTRY_W-1:0] i2_chain,
    input wire [                  `RFA_LINE_W-1:0] i2_line,
    input wire                                     i3_start,
    input wire [                      ENTRY_W-1:0] i3_chain,
    input wire [                  `RFA_LINE_W-1:0] i3_line,
    input wire [                      ENTRY_W-1:0] chain_pick,
    input wire [          NUM_ENTRY*NUM_ENTRY-1:0] older
);

  `include "rfa_defs.vh"

  localparam integer EV_LOST = 1;
  localparam integer GRAN_HI = 1;

  wire is_skip_high = is_skip_read[GRAN_HI];
  wire lost_valid = ca_ev_valid[EV_LOST];
  wire [RFA_SET_W+RFA_WAY_W-1:0] lost_index = {
    ca_ev_set[EV_LOST*RFA_SET_W+:RFA_SET_W], ca_ev_way[EV_LOST*RFA_WAY_W+:RFA_WAY_W]
  };

  // ALLOCATION
  // A request is allocated in its I3, two cycles after its lookup, and ingress admits it in
  // I2 with the room flag for one entry, or for two when the request ahead is allocated.
  a_alloc_follows_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) al_valid |-> $past(lk_valid, 2));

  a_alloc_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 al_valid |-> $past(
      al_valid ? tr_alloc_two_ok : tr_alloc_ok
  ));

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) al_valid |-> !en_valid[alloc_entry]);

  a_room_flags_nested :
  assert property (@(posedge clk) disable iff (!rst_n) tr_alloc_two_ok |-> tr_alloc_ok);

  a_cam_one_chain_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> $onehot0(cam_hit));

  // A lookup carried into I2 whose chain is still valid names a chain of its line, and no
  // chain ends while an admitted request in I2 or the allocation of I3 names it. A chain may
  // end while a lookup is in I1, and that request then starts a new chain.
  a_lookup_chain_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      i2_valid && i2_hit && ch_valid[i2_chain]
      |-> (ch_line[i2_chain*`RFA_LINE_W+:`RFA_LINE_W] == i2_line));

  wire [NUM_ENTRY-1:0] lookup_names =
      ((i2_valid && i2_hit && lk_admit && ch_valid[i2_chain]) ? (NUM_ENTRY'(1) << i2_chain) : '0)
      | ((al_valid && !i3_start) ? (NUM_ENTRY'(1) << i3_chain) : '0);

  reg [NUM_ENTRY-1:0] names_reg;
  reg [NUM_ENTRY-1:0] chains_reg;
  reg names_valid_reg;

  always @(posedge clk) begin
    names_reg  <= lookup_names;
    chains_reg <= ch_valid;
    if (!rst_n) begin
      names_valid_reg <= 1'b0;
    end else begin
      names_valid_reg <= 1'b1;
    end
  end

  a_end_not_joined :
  assert property (@(posedge clk) disable iff (!rst_n)
      names_valid_reg |-> ((chains_reg & ~ch_valid & names_reg) == '0));

  reg i2_line_free;
  integer l;
  always @(*) begin
    i2_line_free = 1'b1;
    for (l = 0; l < NUM_ENTRY; l = l + 1) begin
      if (ch_valid[l] && (ch_line[l*`RFA_LINE_W+:`RFA_LINE_W] == i2_line)) i2_line_free = 1'b0;
    end
  end

  a_lookup_miss_no_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      i2_valid && !(i2_hit && ch_valid[i2_chain]) |-> i2_line_free);

  a_join_live_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      al_valid && !i3_start
      |-> ch_valid[i3_chain] && (ch_line[i3_chain*`RFA_LINE_W+:`RFA_LINE_W] == i3_line));

  // ISSUE
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue_grant));

  a_pick_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_grant & ~issue_request) == '0);

  a_pick_is_queued_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issue_grant & ~(en_valid & en_head & en_queued)) == '0);

  a_head_is_queued :
  assert property (@(posedge clk) disable iff (!rst_n) (en_head & ~(en_valid & en_queued)) == '0);

  a_issue_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_grant != '0) |=> is_valid);

  a_skip_high_only_wide :
  assert property (@(posedge clk) disable iff (!rst_n) is_valid && (is_size != RFA_SIZE_128)
      |-> !is_skip_high);

  a_operands_three_later :
  assert property (@(posedge clk) disable iff (!rst_n) ##3 (op_valid == $past(is_valid, 3)));

  // FREE
  a_free_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_free_valid |-> en_valid[rs_free_entry] && !en_queued[rs_free_entry]);

  a_free_not_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_free_valid && tr_tret_valid |-> rs_free_entry != tr_tret_entry);

  // MISS REQUEST
  // The cache acknowledges a miss shown and not new, never in two cycles in a row, and the
  // tracker sees that acknowledge one cycle later.
  localparam [1:0] LS_NEED = 2'd3;

  wire [NUM_ENTRY-1:0] line_needed;
  genvar c;
  for (c = 0; c < NUM_ENTRY; c = c + 1) begin : gen_needed
    assign line_needed[c] = ch_valid[c] && (ch_state[2*c+:2] == LS_NEED) && ch_head_valid[c];
  end

  a_miss_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(miss_grant));

  a_miss_ack_rule :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ca_miss_ack |-> $past(
      tr_miss_valid && !tr_miss_new && !ca_miss_ack
  ));

  a_miss_ack_needs_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      ca_miss_ack |-> last_valid && ch_valid[last_chain] && (ch_state[2*last_chain+:2] == LS_NEED)
      && (ch_line[last_chain*`RFA_LINE_W+:`RFA_LINE_W] == $past(
      tr_miss_line
  )));

  a_miss_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 ca_miss_ack |=> !(tr_miss_valid && (tr_miss_line == $past(
      tr_miss_line, 2
  ))));

  a_miss_new_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 tr_miss_new == (tr_miss_valid && !($past(
      tr_miss_valid
  ) && ($past(
      miss_chain
  ) == miss_chain))));

  a_new_miss_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_miss_valid && tr_miss_new && line_needed[miss_chain]
      |=> tr_miss_valid && !tr_miss_new && $stable(
      tr_miss_line
  ));

  a_miss_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_miss_valid |-> ch_valid[miss_chain] && (ch_state[2*miss_chain+:2] == LS_NEED)
      && (ch_live[miss_chain*$clog2(
      NUM_ENTRY+1
  )+:$clog2(
      NUM_ENTRY+1
  )] != '0));

  a_miss_chain_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_miss_valid |-> ch_valid[miss_chain] && ch_head_valid[miss_chain]);

  // TIMEOUT RETRY HANDSHAKE
  a_tret_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_tret_valid && !rs_tret_ready |=> tr_tret_valid && $stable(
      tr_tret_entry
  ) && $stable(
      tr_tret_rid
  ) && $stable(
      tr_tret_seq
  ) && $stable(
      tr_tret_pool
  ));

  a_tret_entry_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_tret_valid |-> en_valid[tr_tret_entry] && !en_queued[tr_tret_entry]);

  // CHAIN WAITING FOR ITS FILL
  // A miss timeout can empty a chain whose way is still PEND. The chain must stay until the
  // fill, so that a snoop on the way arms it and the resends are counted at FILL_DONE.
  localparam [1:0] LS_FILL = 2'd1;

  wire [NUM_ENTRY-1:0] fill_wait;
  for (c = 0; c < NUM_ENTRY; c = c + 1) begin : gen_fill_wait
    assign fill_wait[c] = ch_valid[c] && (ch_state[2*c+:2] == LS_FILL);
  end

  a_fill_chain_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (end_pick & fill_wait) == '0);

  // CHAIN END WAIT
  // One chain ends per cycle, so an empty chain can be passed over, at most NUM_ENTRY - 1
  // times in a row. The wait of an empty chain counts from its last free to its end and
  // leaves out only the cycles in which it owes a hold done, so a hold or any other cause
  // that takes it out of the candidates for a cycle shows up here.
  localparam integer LIVE_W = $clog2(NUM_ENTRY + 1);

  wire [NUM_ENTRY-1:0] chain_empty;

  for (c = 0; c < NUM_ENTRY; c = c + 1) begin : gen_end_wait
    reg [ENTRY_W-1:0] passed_reg;
    reg [  ENTRY_W:0] empty_wait_reg;

    assign chain_empty[c] = ch_valid[c] && !fill_wait[c] && (ch_live[c*LIVE_W+:LIVE_W] == '0);

    always @(posedge clk) begin
      if (!rst_n || !end_candidate[c] || end_pick[c]) begin
        passed_reg <= '0;
      end else begin
        passed_reg <= passed_reg + 1'b1;
      end
      if (!rst_n || !chain_empty[c] || end_pick[c]) begin
        empty_wait_reg <= '0;
      end else if (!ch_done_req[c]) begin
        empty_wait_reg <= empty_wait_reg + 1'b1;
      end
    end

    a_end_wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        end_candidate[c] && !end_pick[c] |-> passed_reg < ENTRY_W'(NUM_ENTRY - 1));

    a_empty_chain_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        end_candidate[c] && !end_pick[c] |-> empty_wait_reg < (ENTRY_W + 1)'(NUM_ENTRY - 1));

    // a hold done is owed only by a chain that had work when its hold came
    a_no_done_owed_when_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        chain_empty[c] && !ch_done_req[c] |=> !ch_done_req[c]);

    a_no_done_owed_after_end :
    assert property (@(posedge clk) disable iff (!rst_n) !ch_valid[c] |-> !ch_done_req[c]);
  end

  // HOLD DONES
  // A done owed by a chain leaves behind other dones only, one per cycle, and the done of a
  // hold on an empty chain leaves in the next cycle.
  a_done_owed_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) (ch_done_req != '0) |=> tr_hold_done_valid);

  reg [`RFA_SET_W+`RFA_WAY_W-1:0] co_hold_index_reg;

  always @(posedge clk) begin
    co_hold_index_reg <= co_hold_index;
  end

  a_direct_done_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hold_direct != '0) |=> tr_hold_done_valid && (hold_done_index == co_hold_index_reg));

  a_direct_done_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hold_direct));

  // the rotating pick wraps past the last ended chain while another chain waits
  reg wrap_pick;

  always @(*) begin : wrap_check
    integer chain;
    wrap_pick = 1'b0;
    for (chain = 0; chain < NUM_ENTRY; chain = chain + 1) begin
      if (end_pick[chain] && (chain[ENTRY_W-1:0] <= end_last)) wrap_pick = 1'b1;
    end
  end

  c_end_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      wrap_pick && ((end_candidate & ~end_pick) != '0));

  c_hold_direct :
  cover property (@(posedge clk) disable iff (!rst_n) (hold_direct & ~end_pick) != '0);

  // SET PRESSURE
  // A yield read-out takes the way from its chain, so no chain end may clear that way's
  // pin afterwards, when another chain may already hold it.
  a_no_end_after_yield :
  assert property (@(posedge clk) disable iff (!rst_n)
      lost_valid && ca_ev_lost_yield |=> !(tr_chain_end_valid
      && (chain_end_index == $past(
      lost_index
  ))));

  // A yield read-out takes the way from its chain at the LOST event, before the next miss
  // can give it to another chain.
  reg                                 yield_lost_reg;
  reg     [`RFA_SET_W+`RFA_WAY_W-1:0] yield_index_reg;
  reg     [            NUM_ENTRY-1:0] on_lost_way;
  integer                             w;

  always @(posedge clk) begin
    if (!rst_n) begin
      yield_lost_reg <= 1'b0;
    end else begin
      yield_lost_reg <= lost_valid && ca_ev_lost_yield;
    end
    yield_index_reg <= lost_index;
  end

  always @(*) begin
    for (w = 0; w < NUM_ENTRY; w = w + 1) begin
      on_lost_way[w] = ch_valid[w] && ch_has_way[w]
          && ({ch_set[w*`RFA_SET_W+:`RFA_SET_W], ch_way[w*`RFA_WAY_W+:`RFA_WAY_W]} == yield_index_reg);
    end
  end

  a_yield_way_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) yield_lost_reg |-> (on_lost_way == '0));

  a_press_needs_chains :
  assert property (@(posedge clk) disable iff (!rst_n) tr_press_valid |-> $past(
      (ch_valid & ch_has_way) != '0
  ));

  // CHAIN INTEGRITY
  // Every entry keeps the line and a stamp of its allocation, so the allocation order of
  // any two entries is known without the age matrix.
  localparam integer N = NUM_ENTRY;
  localparam integer IW = ENTRY_W;
  localparam integer LW = RFA_LINE_W;
  localparam integer CNT_W = $clog2(NUM_ENTRY + 1);

  reg     [ N-1:0] waiting_reg;
  reg     [ N-1:0] issued_reg;
  reg     [ N-1:0] freed_reg;
  reg     [LW-1:0] line_reg                                   [0:N-1];
  reg     [  31:0] stamp_reg                                  [0:N-1];
  reg     [  31:0] count_reg;

  wire    [ N-1:0] removed = en_tret_next & ~en_tret;
  wire             tret_free = tr_tret_valid && rs_tret_ready;
  integer          e;
  integer          f;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= '0;
      issued_reg  <= '0;
      freed_reg   <= '0;
      count_reg   <= '0;
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        if (removed[e] || (pick_valid && (pick_entry == e[IW-1:0]))) waiting_reg[e] <= 1'b0;
      end
      if (pick_valid) issued_reg[pick_entry] <= 1'b1;
      if (rs_free_valid) begin
        issued_reg[rs_free_entry] <= 1'b0;
        freed_reg[rs_free_entry]  <= 1'b1;
      end
      if (tret_free) freed_reg[tr_tret_entry] <= 1'b1;
      if (al_valid) begin
        waiting_reg[alloc_entry] <= !removed[alloc_entry];
        freed_reg[alloc_entry]   <= 1'b0;
        line_reg[alloc_entry]    <= i3_line;
        stamp_reg[alloc_entry]   <= count_reg;
        count_reg                <= count_reg + 32'd1;
      end
    end
  end

  reg [CNT_W-1:0] queued_count[0:N-1];
  reg [CNT_W-1:0] live_count  [0:N-1];
  reg [CNT_W-1:0] head_count  [0:N-1];
  reg [   IW-1:0] chain_e;
  reg [   IW-1:0] next_e;
  reg [   IW-1:0] tail_e;
  reg             order_ok;
  reg             entry_ok;
  reg             line_ok;
  reg             cam_ok;
  reg             head_ok;
  reg             tail_ok;
  reg             link_ok;
  reg             count_ok;
  reg             i3_ok;
  reg             age_ok;
  reg             release_ok;

  always @(*) begin
    order_ok = 1'b1;
    entry_ok = 1'b1;
    line_ok = 1'b1;
    cam_ok = 1'b1;
    head_ok = 1'b1;
    tail_ok = 1'b1;
    link_ok = 1'b1;
    count_ok = 1'b1;
    i3_ok = 1'b1;
    age_ok = 1'b1;
    release_ok = 1'b1;
    for (e = 0; e < N; e = e + 1) begin
      queued_count[e] = '0;
      live_count[e]   = '0;
      head_count[e]   = '0;
    end

    for (e = 0; e < N; e = e + 1) begin
      chain_e = en_chain[e*IW+:IW];
      next_e  = en_next[e*IW+:IW];
      tail_e  = ch_tail[chain_e*IW+:IW];
      if (en_queued[e]) queued_count[chain_e] = queued_count[chain_e] + 1'b1;
      if (en_valid[e]) live_count[chain_e] = live_count[chain_e] + 1'b1;
      if (en_head[e]) head_count[chain_e] = head_count[chain_e] + 1'b1;

      // entry flags
      if (waiting_reg[e] != en_queued[e]) entry_ok = 1'b0;
      if (en_queued[e] && !en_valid[e]) entry_ok = 1'b0;
      if (en_head[e] && !en_queued[e]) entry_ok = 1'b0;
      if (en_tret[e] && (!en_valid[e] || en_queued[e] || issued_reg[e])) entry_ok = 1'b0;
      if (issued_reg[e] && (!en_valid[e] || en_queued[e])) entry_ok = 1'b0;
      if (tr_tret_valid && (tr_tret_entry == e[IW-1:0])
          && (!en_valid[e] || en_queued[e] || en_tret[e] || issued_reg[e])) begin
        entry_ok = 1'b0;
      end
      if (freed_reg[e] && en_valid[e]) entry_ok = 1'b0;

      // chain of the entry and of its line
      if (en_valid[e] && !ch_valid[chain_e]) line_ok = 1'b0;
      if (en_queued[e] && (ch_line[chain_e*LW+:LW] != line_reg[e])) line_ok = 1'b0;

      // tail and links
      if (en_queued[e]) begin
        if (!ch_head_valid[chain_e] || !en_queued[tail_e] || (en_chain[tail_e*IW+:IW] != chain_e)) begin
          tail_ok = 1'b0;
        end
        if ((tail_e != e[IW-1:0]) && (stamp_reg[tail_e] < stamp_reg[e])) tail_ok = 1'b0;
        if (en_tail[e] != (tail_e == e[IW-1:0])) tail_ok = 1'b0;
      end
      if (en_queued[e] && (tail_e != e[IW-1:0])) begin
        if (!en_queued[next_e] || (en_chain[next_e*IW+:IW] != chain_e)
            || (stamp_reg[next_e] <= stamp_reg[e])) begin
          link_ok = 1'b0;
        end
      end

      for (f = 0; f < N; f = f + 1) begin
        if (en_head[e] && en_queued[f] && (f != e) && (en_chain[f*IW+:IW] == chain_e)
            && (stamp_reg[f] < stamp_reg[e])) begin
          head_ok = 1'b0;
        end
        if (en_queued[e] && (tail_e != e[IW-1:0]) && en_queued[f]
            && (en_chain[f*IW+:IW] == chain_e) && (stamp_reg[f] > stamp_reg[e])
            && (stamp_reg[f] < stamp_reg[next_e])) begin
          link_ok = 1'b0;
        end
        if (en_valid[e] && en_valid[f] && (f != e)
            && (older[e*N+f] != (stamp_reg[f] < stamp_reg[e]))) begin
          age_ok = 1'b0;
        end
        if (ch_valid[e] && ch_valid[f] && (f > e) && (ch_line[e*LW+:LW] == ch_line[f*LW+:LW])) begin
          cam_ok = 1'b0;
        end
      end

      // no older entry of the picked line still waits
      if (pick_valid && waiting_reg[e] && (pick_entry != e[IW-1:0])
          && (line_reg[e] == line_reg[pick_entry]) && (stamp_reg[e] < stamp_reg[pick_entry])) begin
        order_ok = 1'b0;
      end
    end

    for (e = 0; e < N; e = e + 1) begin
      if (ch_valid[e]) begin
        if (ch_queued[e*CNT_W+:CNT_W] != queued_count[e]) count_ok = 1'b0;
        if (ch_live[e*CNT_W+:CNT_W] != live_count[e]) count_ok = 1'b0;
        if (head_count[e] != (ch_head_valid[e] ? 1 : 0)) head_ok = 1'b0;
        if (ch_head_valid[e] != (queued_count[e] != '0)) head_ok = 1'b0;
      end
    end

    // I3 allocation and the next free entry and chain slot
    if (al_valid) begin
      if (!i3_start && (!ch_valid[i3_chain] || (ch_line[i3_chain*LW+:LW] != i3_line))) i3_ok = 1'b0;
      if (i3_start && ch_valid[i3_chain]) i3_ok = 1'b0;
      for (e = 0; e < N; e = e + 1) begin
        if (i3_start && ch_valid[e] && (ch_line[e*LW+:LW] == i3_line)) i3_ok = 1'b0;
      end
    end
    if (tr_alloc_ok && (en_valid[alloc_entry] || ch_valid[chain_pick])) i3_ok = 1'b0;

    // released once, by one path
    if (tret_free && (!en_valid[tr_tret_entry] || freed_reg[tr_tret_entry] || issued_reg[tr_tret_entry])) begin
      release_ok = 1'b0;
    end
    if (rs_free_valid && freed_reg[rs_free_entry]) release_ok = 1'b0;
  end

  // The simulator can see the random initial clock as a rising edge at time zero, so that
  // edge is not checked.
  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) order_ok);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) release_ok);

  a_one_chain_per_line :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cam_ok);

  a_entry_flags :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) entry_ok);

  a_entry_on_line_chain :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) line_ok);

  a_chain_head :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) head_ok);

  a_chain_tail :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) tail_ok);

  a_chain_links :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) link_ok);

  a_chain_counts :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) count_ok);

  a_i3_alloc :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) i3_ok);

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) age_ok);

  a_request_valid_head :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_request & ~(en_valid & en_head)) == '0);

  // CORNERS
  c_yield_lost :
  cover property (@(posedge clk) disable iff (!rst_n) lost_valid && ca_ev_lost_yield);

  c_issue_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) is_valid ##1 is_valid);

  c_tret_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tr_tret_valid && !rs_tret_ready);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) !tr_alloc_ok);

endmodule

bind rfa_tracker rfa_tracker_sva #(
    .NUM_ENTRY(NUM_ENTRY),
    .ENTRY_W  (ENTRY_W)
) u_rfa_tracker_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .lk_valid          (lk_valid),
    .lk_admit          (lk_admit),
    .tr_alloc_ok       (tr_alloc_ok),
    .tr_alloc_two_ok   (tr_alloc_two_ok),
    .al_valid          (al_valid),
    .alloc_entry       (entry_pick_reg),
    .en_valid          (en_valid_reg),
    .en_head           (en_head_reg),
    .en_queued         (en_queued_reg),
    .en_tail           (en_tail_reg),
    .cam_hit           (u_chain.u_lookup.cam_hit),
    .issue_request     (u_pick.issue_request),
    .issue_grant       (u_pick.issue_grant),
    .miss_grant        (u_pick.miss_grant),
    .is_valid          (is_valid),
    .op_valid          (op_valid),
    .rs_free_valid     (rs_free_valid),
    .rs_free_entry     (rs_free_entry),
    .tr_miss_valid     (tr_miss_valid),
    .tr_miss_line      (tr_miss_line),
    .tr_miss_new       (tr_miss_new),
    .miss_chain        (u_chain.u_ask.miss_chain_reg),
    .last_valid        (u_chain.u_ask.last_valid_reg),
    .last_chain        (u_chain.u_ask.last_chain_reg),
    .ca_miss_ack       (ca_miss_ack),
    .tr_tret_valid     (tr_tret_valid),
    .tr_tret_entry     (tr_tret_entry),
    .tr_tret_rid       (tr_tret_rid),
    .tr_tret_seq       (tr_tret_seq),
    .tr_tret_pool      (tr_tret_pool),
    .rs_tret_ready     (rs_tret_ready),
    .is_skip_read      (is_skip_read),
    .is_size           (is_size),
    .ca_ev_valid       (ca_ev_valid),
    .ca_ev_set         (ca_ev_set),
    .ca_ev_way         (ca_ev_way),
    .ca_ev_lost_yield  (ca_ev_lost_yield),
    .tr_chain_end_valid(tr_chain_end_valid),
    .chain_end_index   ({tr_chain_end_set, tr_chain_end_way}),
    .end_pick          (u_chain.end_pick_onehot),
    .end_candidate     (u_chain.u_end.end_candidate),
    .end_last          (u_chain.u_end.end_last_reg),
    .ch_done_req       (u_chain.ch_done_req_reg),
    .hold_direct       (u_chain.hold_direct),
    .co_hold_index     ({co_hold_set, co_hold_way}),
    .tr_hold_done_valid(tr_hold_done_valid),
    .hold_done_index   ({tr_hold_done_set, tr_hold_done_way}),
    .tr_press_valid    (tr_press_valid),
    .ch_valid          (u_chain.ch_valid_reg),
    .ch_has_way        (u_chain.ch_has_way_reg),
    .ch_head_valid     (u_chain.ch_head_valid_reg),
    .ch_state          (u_chain.ch_state_reg),
    .ch_set            (u_chain.ch_set_reg),
    .ch_way            (u_chain.ch_way_reg),
    .pick_valid        (pick_valid),
    .pick_entry        (pick_entry),
    .en_tret           (en_tret_reg),
    .en_tret_next      (en_tret_next),
    .en_chain          (en_chain_reg),
    .en_next           (en_next_reg),
    .ch_line           (u_chain.ch_line_reg),
    .ch_tail           (u_chain.ch_tail_reg),
    .ch_live           (u_chain.ch_live_reg),
    .ch_queued         (u_chain.ch_queued_reg),
    .i2_valid          (u_chain.u_lookup.i2_valid_reg),
    .i2_hit            (u_chain.u_lookup.i2_hit_reg),
    .i2_chain          (u_chain.u_lookup.i2_chain_reg),
    .i2_line           (u_chain.u_lookup.i2_line_reg),
    .i3_start          (u_chain.u_lookup.i3_start_reg),
    .i3_chain          (u_chain.i3_chain),
    .i3_line           (u_chain.u_lookup.i3_line_reg),
    .chain_pick        (u_chain.u_lookup.chain_pick_reg),
    .older             (u_pick.u_age.older_reg)
);
