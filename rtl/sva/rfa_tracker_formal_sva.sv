// Simulation twin of the rfa_tracker proof: same-line order, chain tails and single frees.
`include "rfa_widths.vh"

module rfa_tracker_formal_sva #(
    parameter integer NUM_ENTRY = 64,
    parameter integer ENTRY_W   = 6
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             lk_valid,
    input wire                             lk_admit,
    input wire [           `RFA_SET_W-1:0] ca_lk_set,
    input wire [           `RFA_WAY_W-1:0] ca_lk_way,
    input wire                             ca_lk_hit,
    input wire [                      2:0] ca_lk_state,
    input wire                             co_tmo_valid,
    input wire [           `RFA_SET_W-1:0] co_tmo_set,
    input wire [           `RFA_WAY_W-1:0] co_tmo_way,
    input wire                             i3_start,
    input wire                             i3_has_way,
    input wire [              ENTRY_W-1:0] i3_chain,
    input wire [          `RFA_LINE_W-1:0] i3_line,
    input wire                             ca_miss_ack,
    input wire [           `RFA_SET_W-1:0] ca_miss_set,
    input wire                             tr_miss_valid,
    input wire [          `RFA_LINE_W-1:0] tr_miss_line,
    input wire                             tr_miss_new,
    input wire                             miss_last_valid,
    input wire [              ENTRY_W-1:0] miss_last_chain,
    input wire [          2*NUM_ENTRY-1:0] ch_state_reg,
    input wire                             tr_alloc_ok,
    input wire                             tr_alloc_two_ok,
    input wire                             al_valid,
    input wire [              ENTRY_W-1:0] alloc_entry,
    input wire [              ENTRY_W-1:0] chain_pick,
    input wire                             pick_valid,
    input wire [              ENTRY_W-1:0] pick_entry,
    input wire [            NUM_ENTRY-1:0] en_valid_reg,
    input wire [            NUM_ENTRY-1:0] en_head_reg,
    input wire [            NUM_ENTRY-1:0] en_queued_reg,
    input wire [            NUM_ENTRY-1:0] en_tret_reg,
    input wire [            NUM_ENTRY-1:0] en_tret_next,
    input wire [            NUM_ENTRY-1:0] ch_valid_reg,
    input wire [NUM_ENTRY*`RFA_LINE_W-1:0] ch_line_reg,
    input wire [    NUM_ENTRY*ENTRY_W-1:0] ch_tail_reg,
    input wire [            NUM_ENTRY-1:0] ch_has_way_reg,
    input wire [ NUM_ENTRY*`RFA_SET_W-1:0] ch_set_reg,
    input wire [ NUM_ENTRY*`RFA_WAY_W-1:0] ch_way_reg,
    input wire                             rs_free_valid,
    input wire [              ENTRY_W-1:0] rs_free_entry,
    input wire                             tr_tret_valid,
    input wire [              ENTRY_W-1:0] tr_tret_entry,
    input wire                             rs_tret_ready
);

  `include "rfa_defs.vh"

  localparam integer N = NUM_ENTRY;
  localparam integer IW = ENTRY_W;
  localparam integer LW = RFA_LINE_W;
  localparam integer SW = RFA_SET_W;
  localparam integer WW = RFA_WAY_W;

  // SHADOW OF EVERY ENTRY
  // The proof follows two allocations to one symbolic line. Here each entry keeps the line
  // and age it was allocated with, and the older entry of its line it must wait for.
  reg     [ N-1:0] pending_reg;
  reg     [ N-1:0] issued_reg;
  reg     [ N-1:0] freed_reg;
  reg     [ N-1:0] pred_valid_reg;
  reg     [IW-1:0] pred_reg                                   [0:N-1];
  reg     [LW-1:0] line_reg                                   [0:N-1];
  reg     [  31:0] stamp_reg                                  [0:N-1];
  reg     [  31:0] age_reg;

  wire    [ N-1:0] removed = en_tret_next & ~en_tret_reg;
  wire             tret_free = tr_tret_valid && rs_tret_ready;
  reg     [ N-1:0] gone;
  reg              older_found;
  reg     [IW-1:0] older_entry;
  integer          e;

  always @(*) begin
    gone = removed;
    if (pick_valid) gone[pick_entry] = 1'b1;
    older_found = 1'b0;
    older_entry = {IW{1'b0}};
    for (e = 0; e < N; e = e + 1) begin
      if (pending_reg[e] && !gone[e] && (line_reg[e] == i3_line)
          && (!older_found || (stamp_reg[e] > stamp_reg[older_entry]))) begin
        older_found = 1'b1;
        older_entry = e[IW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg    <= '0;
      issued_reg     <= '0;
      freed_reg      <= '0;
      pred_valid_reg <= '0;
      age_reg        <= '0;
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        if (gone[e]) pending_reg[e] <= 1'b0;
        if (pred_valid_reg[e] && gone[pred_reg[e]]) pred_valid_reg[e] <= 1'b0;
      end
      if (pick_valid) issued_reg[pick_entry] <= 1'b1;
      if (rs_free_valid) begin
        issued_reg[rs_free_entry] <= 1'b0;
        freed_reg[rs_free_entry]  <= 1'b1;
      end
      if (tret_free) freed_reg[tr_tret_entry] <= 1'b1;
      if (al_valid) begin
        pending_reg[alloc_entry]    <= !gone[alloc_entry];
        freed_reg[alloc_entry]      <= 1'b0;
        pred_valid_reg[alloc_entry] <= older_found;
        pred_reg[alloc_entry]       <= older_entry;
        line_reg[alloc_entry]       <= i3_line;
        stamp_reg[alloc_entry]      <= age_reg;
        age_reg                     <= age_reg + 32'd1;
      end
    end
  end

  // CHAINS
  // A chain tail must be the youngest entry of its line. Once the tail entry has been freed
  // and reused, no entry of the line may still be queued.
  reg chains_unique;
  reg ways_unique;
  reg tails_ok;
  reg [IW-1:0] tail;
  integer c;
  integer d;

  always @(*) begin
    chains_unique = 1'b1;
    ways_unique = 1'b1;
    tails_ok = 1'b1;
    for (c = 0; c < N; c = c + 1) begin
      for (d = c + 1; d < N; d = d + 1) begin
        if (ch_valid_reg[c] && ch_valid_reg[d] && (ch_line_reg[c*LW+:LW] == ch_line_reg[d*LW+:LW])) begin
          chains_unique = 1'b0;
        end
        if (ch_valid_reg[c] && ch_valid_reg[d] && ch_has_way_reg[c] && ch_has_way_reg[d]
            && (ch_set_reg[c*SW+:SW] == ch_set_reg[d*SW+:SW]) && (ch_way_reg[c*WW+:WW] == ch_way_reg[d*WW+:WW])) begin
          ways_unique = 1'b0;
        end
      end
      tail = ch_tail_reg[c*IW+:IW];
      if (ch_valid_reg[c]) begin
        for (e = 0; e < N; e = e + 1) begin
          if (en_valid_reg[e] && (line_reg[e] == ch_line_reg[c*LW+:LW])) begin
            if (en_valid_reg[tail] && (line_reg[tail] == ch_line_reg[c*LW+:LW])) begin
              if (stamp_reg[e] > stamp_reg[tail]) tails_ok = 1'b0;
            end else if (en_queued_reg[e]) begin
              tails_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // LOOKUP WAY
  // Only a record that starts a chain is read, in I3. Its way must be held by no chain,
  // because one timeout or hold would then match both.
  reg lookup_way_free;
  always @(*) begin
    lookup_way_free = 1'b1;
    for (c = 0; c < N; c = c + 1) begin
      if (ch_valid_reg[c] && ch_has_way_reg[c] && (ch_set_reg[c*SW+:SW] == ca_lk_set)
          && (ch_way_reg[c*WW+:WW] == ca_lk_way)) begin
        lookup_way_free = 1'b0;
      end
    end
  end

  // ROOM AND THE MISS ACKNOWLEDGE
  localparam integer CNT_W = $clog2(NUM_ENTRY + 1);
  localparam [1:0] LS_NEED = 2'd3;

  reg [CNT_W-1:0] free_entries;
  reg [CNT_W-1:0] free_chains;
  reg             room_ok;
  reg             ack_ok_reg;
  reg [   SW-1:0] ack_set_reg;
  reg [   LW-1:0] ack_line_reg;

  always @(*) begin
    free_entries = '0;
    free_chains  = '0;
    for (c = 0; c < N; c = c + 1) begin
      if (!en_valid_reg[c]) free_entries = free_entries + 1'b1;
      if (!ch_valid_reg[c]) free_chains = free_chains + 1'b1;
    end
    room_ok = (tr_alloc_ok == ((free_entries != '0) && (free_chains != '0)))
        && (tr_alloc_two_ok == ((free_entries > 1) && (free_chains > 1)))
        && !(tr_alloc_ok && (en_valid_reg[alloc_entry] || ch_valid_reg[chain_pick]));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_ok_reg <= 1'b0;
    end else begin
      ack_ok_reg <= tr_miss_valid && !tr_miss_new && !ca_miss_ack;
    end
    ack_set_reg  <= tr_miss_line[SW-1:0];
    ack_line_reg <= tr_miss_line;
  end

  // PROPERTIES
  // The simulator can see the random initial clock as a rising edge at time zero, before
  // the testbench has driven its inputs, so that edge is not checked.
  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pick_valid |-> !pred_valid_reg[pick_entry]);

  a_head_issue :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pick_valid |-> en_valid_reg[pick_entry] && en_head_reg[pick_entry] && en_queued_reg[pick_entry]);

  a_one_chain :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) chains_unique);

  a_tail_youngest :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) tails_ok);

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      al_valid |-> !en_valid_reg[alloc_entry]);

  a_join_live_chain :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      al_valid && !i3_start |-> ch_valid_reg[i3_chain] && (ch_line_reg[i3_chain*LW+:LW] == i3_line));

  a_room_flags :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) room_ok);

  a_miss_ack_needs_line :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ca_miss_ack |-> miss_last_valid && ch_valid_reg[miss_last_chain]
      && (ch_state_reg[2*miss_last_chain+:2] == LS_NEED)
      && (ch_line_reg[miss_last_chain*LW+:LW] == ack_line_reg));

  a_tret_once :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      tret_free |-> en_valid_reg[tr_tret_entry] && !freed_reg[tr_tret_entry] && !issued_reg[tr_tret_entry]);

  a_free_live :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      rs_free_valid |-> !freed_reg[rs_free_entry]);

  // ASSUMPTIONS OF THE PROOF
  a_free_issued :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      rs_free_valid |-> issued_reg[rs_free_entry]);

  a_free_not_tret :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !(rs_free_valid && tret_free && (rs_free_entry == tr_tret_entry)));

  a_alloc_follows_lookup :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) al_valid |-> $past(
      lk_valid, 2
  ));

  a_alloc_follows_admit :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ##1 al_valid == $past(
      lk_admit
  ));

  a_admit_with_room :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ##1 lk_admit |-> $past(
      lk_valid
  ) && (al_valid ? tr_alloc_two_ok : tr_alloc_ok));

  a_miss_ack_rule :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ca_miss_ack |-> ack_ok_reg && (ca_miss_set == ack_set_reg));

  // Two live chains on one (set, way) would both take a timeout, hold or fill meant for
  // one of them.
  a_chain_way_unique :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ways_unique);

  a_lookup_way_free :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      al_valid && i3_start && i3_has_way |-> lookup_way_free);

  // TIMEOUT AGAINST A CHAIN THAT ASKS FOR ITS LINE
  reg     tmo_on_need;
  integer t;
  always @(*) begin
    tmo_on_need = 1'b0;
    for (t = 0; t < N; t = t + 1) begin
      if (co_tmo_valid && ch_valid_reg[t] && ch_has_way_reg[t] && (ch_state_reg[2*t+:2] == 2'd3)
          && (ch_set_reg[t*SW+:SW] == co_tmo_set) && (ch_way_reg[t*WW+:WW] == co_tmo_way)) begin
        tmo_on_need = 1'b1;
      end
    end
  end

  // The tracker proof assumes that a miss timeout names only the way of an outstanding
  // acquire, never that of a chain still asking for its line.
  a_tmo_not_on_asking_chain :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !tmo_on_need);

  // A PEND way always has the chain of its line, so a request that starts a chain never
  // reads one. Without the HELD report the record of a snoop wait would read PEND here.
  a_no_start_on_pend_record :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      al_valid && i3_start && ca_lk_hit |-> ca_lk_state != RFA_WS_PEND);

  a_lookup_set :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      al_valid |-> ca_lk_set == i3_line[SW-1:0]);

endmodule

bind rfa_tracker rfa_tracker_formal_sva #(
    .NUM_ENTRY(NUM_ENTRY),
    .ENTRY_W  (ENTRY_W)
) u_rfa_tracker_formal_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .lk_valid       (lk_valid),
    .lk_admit       (lk_admit),
    .ca_lk_set      (ca_lk_set),
    .ca_lk_way      (ca_lk_way),
    .ca_lk_hit      (ca_lk_hit),
    .ca_lk_state    (ca_lk_state),
    .co_tmo_valid   (co_tmo_valid),
    .co_tmo_set     (co_tmo_set),
    .co_tmo_way     (co_tmo_way),
    .i3_start       (u_chain.u_lookup.i3_start_reg),
    .i3_has_way     (u_chain.i3_has_way),
    .i3_chain       (u_chain.i3_chain),
    .i3_line        (u_chain.u_lookup.i3_line_reg),
    .ca_miss_ack    (ca_miss_ack),
    .ca_miss_set    (ca_miss_set),
    .tr_miss_valid  (tr_miss_valid),
    .tr_miss_line   (tr_miss_line),
    .tr_miss_new    (tr_miss_new),
    .miss_last_valid(u_chain.u_ask.last_valid_reg),
    .miss_last_chain(u_chain.u_ask.last_chain_reg),
    .ch_state_reg   (u_chain.ch_state_reg),
    .tr_alloc_ok    (tr_alloc_ok),
    .tr_alloc_two_ok(tr_alloc_two_ok),
    .al_valid       (al_valid),
    .alloc_entry    (entry_pick_reg),
    .chain_pick     (u_chain.u_lookup.chain_pick_reg),
    .pick_valid     (pick_valid),
    .pick_entry     (pick_entry),
    .en_valid_reg   (en_valid_reg),
    .en_head_reg    (en_head_reg),
    .en_queued_reg  (en_queued_reg),
    .en_tret_reg    (en_tret_reg),
    .en_tret_next   (en_tret_next),
    .ch_valid_reg   (u_chain.ch_valid_reg),
    .ch_line_reg    (u_chain.ch_line_reg),
    .ch_tail_reg    (u_chain.ch_tail_reg),
    .ch_has_way_reg (u_chain.ch_has_way_reg),
    .ch_set_reg     (u_chain.ch_set_reg),
    .ch_way_reg     (u_chain.ch_way_reg),
    .rs_free_valid  (rs_free_valid),
    .rs_free_entry  (rs_free_entry),
    .tr_tret_valid  (tr_tret_valid),
    .tr_tret_entry  (tr_tret_entry),
    .rs_tret_ready  (rs_tret_ready)
);
