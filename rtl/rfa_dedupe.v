// Sequence windows of every requester, the response pool and replay.
`include "rfa_widths.vh"
module rfa_dedupe #(
    parameter integer NUM_RID      = `RFA_NUM_RID,
    parameter integer RID_W        = $clog2(NUM_RID),
    parameter integer WINDOW       = `RFA_WINDOW,
    parameter integer NUM_POOL     = `RFA_NUM_POOL,
    parameter integer POOL_W       = $clog2(NUM_POOL),
    parameter integer POOL_RESERVE = `RFA_POOL_RESERVE,
    parameter integer CLASS_W      = `RFA_DQ_CLASS_W,
    parameter integer REPLAY_DEPTH = `RFA_REPLAY_DEPTH,
    parameter integer RPL_FREE_W   = $clog2(REPLAY_DEPTH + 1)  // derived, leave at default
) (
    input wire clk,
    input wire rst_n,

    // CLASSIFICATION FROM INGRESS (I1)
    input  wire                  dq_valid,          // flit leaves I1, apply its ack
    input  wire [     RID_W-1:0] dq_rid,
    input  wire [`RFA_SEQ_W-1:0] dq_seq,
    input  wire [`RFA_SEQ_W-1:0] dq_ack,
    output reg  [   CLASS_W-1:0] dd_class,
    output reg                   dd_pool_ok,        // room when the request ahead takes no entry
    output reg                   dd_pool_ok_taken,  // room when it takes one
    output reg  [    POOL_W-1:0] dd_pool_idx,
    output reg                   dd_ack_err,
    output wire [RPL_FREE_W-1:0] dd_rpl_free,

    // COMMITS FROM INGRESS (I3)
    input wire                  dq_commit_new,
    input wire                  dq_commit_replay,
    input wire [     RID_W-1:0] dq_commit_rid,
    input wire [`RFA_SEQ_W-1:0] dq_commit_seq,
    input wire [    POOL_W-1:0] dq_commit_pool,

    // CAPTURE AND CANCEL FROM RESP
    input  wire                     rs_cap_valid,
    input  wire [        RID_W-1:0] rs_cap_rid,
    input  wire [   `RFA_SEQ_W-1:0] rs_cap_seq,
    input  wire [       POOL_W-1:0] rs_cap_pool,
    input  wire [`RFA_STATUS_W-1:0] rs_cap_status,
    input  wire [ `RFA_VALUE_W-1:0] rs_cap_value,
    output wire                     dd_cap_ready,
    input  wire                     rs_cancel_valid,
    input  wire [        RID_W-1:0] rs_cancel_rid,
    input  wire [   `RFA_SEQ_W-1:0] rs_cancel_seq,
    input  wire [       POOL_W-1:0] rs_cancel_pool,

    // REPLAY TO RESP
    output wire                     dd_rpl_valid,
    output wire [        RID_W-1:0] dd_rpl_rid,
    output wire [   `RFA_SEQ_W-1:0] dd_rpl_seq,
    output wire [`RFA_STATUS_W-1:0] dd_rpl_status,
    output wire [ `RFA_VALUE_W-1:0] dd_rpl_value,
    input  wire                     rs_rpl_ready,

    // ERROR REPORTS
    output wire [                  1:0] dd_ce,         // per pool copy
    output wire [                  1:0] dd_ue,
    output wire [`RFA_POOL_CHECK_W-1:0] dd_syndrome0,
    output wire [`RFA_POOL_CHECK_W-1:0] dd_syndrome1,
    output wire [           POOL_W-1:0] dd_err_row
);

  `include "rfa_defs.vh"

  localparam [CLASS_W-1:0] CLASS_NEW = 0;
  localparam [CLASS_W-1:0] CLASS_MERGE = 1;
  localparam [CLASS_W-1:0] CLASS_REPLAY = 2;
  localparam [CLASS_W-1:0] CLASS_OUTSIDE = 3;

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] SLOT_FREE = 0;
  localparam [STATE_W-1:0] SLOT_IN_FLIGHT = 1;
  localparam [STATE_W-1:0] SLOT_DONE = 2;

  localparam integer SEQ_W = RFA_SEQ_W;
  localparam integer SLOT_W = $clog2(WINDOW);
  localparam integer SLOTS_W = WINDOW * STATE_W;
  localparam integer COUNT_W = $clog2(WINDOW + 1);
  localparam integer FREE_W = $clog2(NUM_POOL + 1);
  localparam integer POOL_WORD_W = RFA_POOL_DATA_W + RFA_POOL_CHECK_W;
  localparam integer HOLD_W = $clog2(REPLAY_DEPTH + 4);
  localparam [FREE_W-1:0] POOL_ALL = NUM_POOL[FREE_W-1:0];
  localparam [HOLD_W-1:0] HOLD_ONE = {{(HOLD_W - 1) {1'b0}}, 1'b1};

  // WINDOW STATE
  reg [NUM_RID*SEQ_W-1:0] base_reg;
  reg [NUM_RID*SLOTS_W-1:0] slot_state_reg;
  reg [NUM_RID*SEQ_W-1:0] base_next;
  reg [NUM_RID*SLOTS_W-1:0] slot_state_next;

  // POOL OWNERS
  reg [NUM_POOL-1:0] pool_free_reg;
  reg [NUM_POOL*RID_W-1:0] owner_rid_reg;
  reg [NUM_POOL*SLOT_W-1:0] owner_slot_reg;
  reg [NUM_POOL-1:0] pool_free_next;
  reg [FREE_W-1:0] free_count_reg;
  reg [FREE_W-1:0] free_count_next;
  reg offer_valid_reg;

  // REPLAY HOLDS
  reg [NUM_POOL*HOLD_W-1:0] hold_count_reg;  // replays between I1 and their pool read
  reg [NUM_POOL*HOLD_W-1:0] hold_count_next;
  reg [NUM_POOL-1:0] orphan_reg;  // released while held, freed by its last replay
  reg [NUM_POOL-1:0] orphan_next;
  reg [NUM_POOL-1:0] held;
  reg [WINDOW-1:0] held_slot;  // requester's slots whose entry is held, by slot index

  // The lowest set bit is found by a tree of pairs, each taking its lower half when that
  // half has a bit set. A loop of ifs over the entries maps to a chain as long as the pool.
  function [POOL_W:0] first_set;  // {found, index}
    input [NUM_POOL-1:0] vector;
    reg [NUM_POOL-1:0] found;
    reg [NUM_POOL*POOL_W-1:0] index;
    reg [POOL_W-1:0] upper_bit;
    integer level;
    integer i;
    begin
      found = vector;
      index = {(NUM_POOL * POOL_W) {1'b0}};
      for (level = 0; level < POOL_W; level = level + 1) begin
        upper_bit = {{(POOL_W - 1) {1'b0}}, 1'b1} << level;
        for (i = 0; i < (NUM_POOL >> (level + 1)); i = i + 1) begin
          index[i*POOL_W+:POOL_W] = found[2*i] ? index[2*i*POOL_W+:POOL_W]
              : (index[(2*i+1)*POOL_W+:POOL_W] | upper_bit);
          found[i] = found[2*i] || found[2*i+1];
        end
      end
      first_set = {found[0], index[POOL_W-1:0] & {POOL_W{found[0]}}};
    end
  endfunction

  // REQUESTER DECODE
  // The requester's window is read through its one-hot select rather than an indexed
  // part-select, which synthesizes as a shifter over every window.
  reg [NUM_RID-1:0] rid_select;
  reg [NUM_RID-1:0] cap_rid_select;
  reg [NUM_RID-1:0] cancel_rid_select;
  reg [NUM_RID-1:0] commit_rid_select;
  reg [  SEQ_W-1:0] cur_base;
  reg [SLOTS_W-1:0] cur_slots;

  always @(*) begin : p_rid_decode
    integer r;
    cur_base  = {SEQ_W{1'b0}};
    cur_slots = {SLOTS_W{1'b0}};
    for (r = 0; r < NUM_RID; r = r + 1) begin
      rid_select[r] = (dq_rid == r[RID_W-1:0]);
      cap_rid_select[r] = (rs_cap_rid == r[RID_W-1:0]);
      cancel_rid_select[r] = (rs_cancel_rid == r[RID_W-1:0]);
      commit_rid_select[r] = (dq_commit_rid == r[RID_W-1:0]);
      cur_base = cur_base | (base_reg[r*SEQ_W+:SEQ_W] & {SEQ_W{rid_select[r]}});
      cur_slots = cur_slots | (slot_state_reg[r*SLOTS_W+:SLOTS_W] & {SLOTS_W{rid_select[r]}});
    end
  end

  // ACK RELEASE AND CLASSIFICATION
  wire    [  SEQ_W-1:0] ack_dist = dq_ack - cur_base;
  wire                  ack_live = (ack_dist != {SEQ_W{1'b0}}) && !ack_dist[SEQ_W-1];
  wire    [ SLOT_W-1:0] base_slot = cur_base[SLOT_W-1:0];

  reg     [ WINDOW-1:0] release_by_dist;  // by distance from the base
  reg     [ WINDOW-1:0] release_mask;  // by slot index
  wire    [COUNT_W-1:0] release_count;
  reg                   release_run;
  reg     [ SLOT_W-1:0] walk_slot;
  reg     [SLOTS_W-1:0] new_slots;
  integer               k;

  always @(*) begin
    release_by_dist = {WINDOW{1'b0}};
    release_run     = ack_live;
    for (k = 0; k < WINDOW; k = k + 1) begin
      walk_slot = base_slot + k[SLOT_W-1:0];
      release_run = release_run && (ack_dist > k[SEQ_W-1:0])
                 && (cur_slots[walk_slot*STATE_W+:STATE_W] == SLOT_DONE);
      release_by_dist[k] = release_run;
    end
  end

  always @(*) begin : p_release_mask
    integer j;
    reg [SLOT_W-1:0] distance;
    for (j = 0; j < WINDOW; j = j + 1) begin
      distance        = j[SLOT_W-1:0] - base_slot;
      release_mask[j] = release_by_dist[distance];
    end
  end

  // RUN LENGTH AND ROOM
  wire [FREE_W-1:0] free_total;
  wire [COUNT_W-1:0] release_taken;
  wire ack_past_stop;
  wire seq_outside;
  wire seq_is_base;
  wire room_alone;
  wire room_taken;
  wire [SEQ_W-1:0] seq_from_base = dq_seq - cur_base;

  rfa_dedupe_room #(
      .WINDOW      (WINDOW),
      .NUM_POOL    (NUM_POOL),
      .POOL_RESERVE(POOL_RESERVE)
  ) u_room (
      .dq_valid       (dq_valid),
      .release_by_dist(release_by_dist),
      .held_slot      (held_slot),
      .base_slot      (base_slot),
      .ack_dist       (ack_dist),
      .seq_from_base  (seq_from_base),
      .free_total     (free_total),
      .dq_commit_new  (dq_commit_new),
      .release_count  (release_count),
      .release_taken  (release_taken),
      .ack_past_stop  (ack_past_stop),
      .seq_outside    (seq_outside),
      .seq_is_base    (seq_is_base),
      .room_alone     (room_alone),
      .room_taken     (room_taken)
  );

  wire ack_err = ack_live && ack_past_stop;

  wire [SEQ_W-1:0] new_base = cur_base + {{(SEQ_W - COUNT_W) {1'b0}}, release_count};
  wire [SLOT_W-1:0] seq_slot = dq_seq[SLOT_W-1:0];
  wire seq_released = release_mask[seq_slot];

  // The commit of this cycle lands at its end, so it is bypassed for a copy two flits behind.
  wire commit_same = dq_commit_new && (dq_commit_rid == dq_rid) && (dq_commit_seq == dq_seq);

  reg [STATE_W-1:0] seq_state;
  reg [CLASS_W-1:0] class_next;
  always @(*) begin
    if (seq_released) begin
      seq_state = SLOT_FREE;
    end else if (commit_same) begin
      seq_state = SLOT_IN_FLIGHT;
    end else begin
      seq_state = cur_slots[seq_slot*STATE_W+:STATE_W];
    end
    if (seq_outside) begin
      class_next = CLASS_OUTSIDE;
    end else begin
      case (seq_state)
        SLOT_IN_FLIGHT: class_next = CLASS_MERGE;
        SLOT_DONE: class_next = CLASS_REPLAY;
        default: class_next = CLASS_NEW;
      endcase
    end
  end

  integer s;
  always @(*) begin
    new_slots = cur_slots;
    for (s = 0; s < WINDOW; s = s + 1) begin
      if (release_mask[s]) begin
        new_slots[s*STATE_W+:STATE_W] = SLOT_FREE;
      end
    end
  end

  // CAPTURE PORT
  wire cap_fire;
  wire replay_read;
  wire [SLOT_W-1:0] cap_slot = rs_cap_seq[SLOT_W-1:0];
  wire [SLOT_W-1:0] cancel_slot = rs_cancel_seq[SLOT_W-1:0];
  wire [SLOT_W-1:0] commit_slot = dq_commit_seq[SLOT_W-1:0];

  // WINDOW UPDATE
  always @(*) begin : p_window_next
    integer r;
    integer w;
    base_next       = base_reg;
    slot_state_next = slot_state_reg;
    for (r = 0; r < NUM_RID; r = r + 1) begin
      if (dq_valid && rid_select[r]) begin
        base_next[r*SEQ_W+:SEQ_W]           = new_base;
        slot_state_next[r*SLOTS_W+:SLOTS_W] = new_slots;
      end
      for (w = 0; w < WINDOW; w = w + 1) begin
        if (dq_commit_new && commit_rid_select[r] && (commit_slot == w[SLOT_W-1:0])) begin
          slot_state_next[r*SLOTS_W+w*STATE_W+:STATE_W] = SLOT_IN_FLIGHT;
        end
        if (cap_fire && cap_rid_select[r] && (cap_slot == w[SLOT_W-1:0])) begin
          slot_state_next[r*SLOTS_W+w*STATE_W+:STATE_W] = SLOT_DONE;
        end
        if (rs_cancel_valid && cancel_rid_select[r] && (cancel_slot == w[SLOT_W-1:0])) begin
          slot_state_next[r*SLOTS_W+w*STATE_W+:STATE_W] = SLOT_FREE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg       <= {(NUM_RID * SEQ_W) {1'b0}};
      slot_state_reg <= {(NUM_RID * SLOTS_W) {1'b0}};
    end else begin
      base_reg       <= base_next;
      slot_state_reg <= slot_state_next;
    end
  end

  // REPLAY ENTRY (I1 TO I3)
  // A flit of class REPLAY names the entry of its DONE slot from I1 on. The entry is held
  // from then until the replay reads it, or until I3 when ingress does not queue the replay.
  wire [POOL_W-1:0] read_entry;
  reg [NUM_POOL-1:0] live_entry;  // owned by a slot that is not FREE
  reg [NUM_POOL-1:0] seq_owner;
  integer h;

  always @(*) begin : p_hold_view
    integer w;
    held_slot = {WINDOW{1'b0}};
    for (h = 0; h < NUM_POOL; h = h + 1) begin
      held[h] = (hold_count_reg[h*HOLD_W+:HOLD_W] != {HOLD_W{1'b0}});
      live_entry[h] = !pool_free_reg[h] && !orphan_reg[h];
      seq_owner[h] = live_entry[h] && (owner_rid_reg[h*RID_W+:RID_W] == dq_rid)
                  && (owner_slot_reg[h*SLOT_W+:SLOT_W] == seq_slot);
      for (w = 0; w < WINDOW; w = w + 1) begin
        if (live_entry[h] && held[h] && (owner_rid_reg[h*RID_W+:RID_W] == dq_rid)
            && (owner_slot_reg[h*SLOT_W+:SLOT_W] == w[SLOT_W-1:0])) begin
          held_slot[w] = 1'b1;
        end
      end
    end
  end

  wire [POOL_W:0] seq_entry = first_set(seq_owner);
  wire hold_start = dq_valid && (class_next == CLASS_REPLAY);

  reg i2_hold_reg;
  reg i3_hold_reg;
  reg [POOL_W-1:0] i2_entry_reg;
  reg [POOL_W-1:0] i3_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      i2_hold_reg <= 1'b0;
      i3_hold_reg <= 1'b0;
    end else begin
      i2_hold_reg <= hold_start;
      i3_hold_reg <= i2_hold_reg;
    end
  end

  always @(posedge clk) begin
    i2_entry_reg <= seq_entry[POOL_W-1:0];
    i3_entry_reg <= i2_entry_reg;
  end

  wire                   hold_drop = i3_hold_reg && !dq_commit_replay;

  // POOL RELEASE, CANCEL AND COMMIT
  // A released entry that is held becomes an orphan. It keeps its row and owner and is
  // never offered, and it is freed in the cycle its hold count reaches zero.
  reg     [NUM_POOL-1:0] release_entry;  // owned by a slot that this ack releases
  reg     [NUM_POOL-1:0] offer_select;
  reg     [NUM_POOL-1:0] commit_select;
  reg     [NUM_POOL-1:0] retire;
  reg     [  HOLD_W-1:0] count_kept;  // hold count after the drop and the read
  reg     [  SLOT_W-1:0] owner_distance;  // from the base, so the release walk is read directly
  reg                    count_zero;
  integer                e;

  // A retiring entry never starts a hold in the same cycle unless the seq search found no
  // owner and so named entry 0, because a live owner of the flit's slot is retired only
  // when its slot is released, and a released slot is not a REPLAY. The zero test of the
  // hold count therefore reads this term instead of seq_entry.
  wire                   start_unowned = hold_start && !seq_entry[POOL_W];

  always @(*) begin
    pool_free_next  = pool_free_reg;
    orphan_next     = orphan_reg;
    hold_count_next = hold_count_reg;
    for (e = 0; e < NUM_POOL; e = e + 1) begin
      offer_select[e] = offer_valid_reg && (dd_pool_idx == e[POOL_W-1:0]);
      commit_select[e] = dq_commit_new && (dq_commit_pool == e[POOL_W-1:0]);
      owner_distance = owner_slot_reg[e*SLOT_W+:SLOT_W] - base_slot;
      release_entry[e] = dq_valid && live_entry[e]
                      && (owner_rid_reg[e*RID_W+:RID_W] == dq_rid)
                      && release_by_dist[owner_distance];
      retire[e] = orphan_reg[e] || release_entry[e];

      // Hold count
      count_kept = hold_count_reg[e*HOLD_W+:HOLD_W];
      if (hold_drop && (i3_entry_reg == e[POOL_W-1:0])) begin
        count_kept = count_kept - HOLD_ONE;
      end
      if (replay_read && (read_entry == e[POOL_W-1:0])) begin
        count_kept = count_kept - HOLD_ONE;
      end
      if (hold_start && (seq_entry[POOL_W-1:0] == e[POOL_W-1:0])) begin
        hold_count_next[e*HOLD_W+:HOLD_W] = count_kept + HOLD_ONE;
      end else begin
        hold_count_next[e*HOLD_W+:HOLD_W] = count_kept;
      end

      // Free or orphan
      if ((e == 0) && start_unowned) begin
        count_zero = (count_kept == {HOLD_W{1'b1}});
      end else begin
        count_zero = (count_kept == {HOLD_W{1'b0}});
      end
      orphan_next[e] = retire[e] && !count_zero;
      if (retire[e] && count_zero) begin
        pool_free_next[e] = 1'b1;
      end
      if (rs_cancel_valid && (rs_cancel_pool == e[POOL_W-1:0])) begin
        pool_free_next[e] = 1'b1;
      end
      if (commit_select[e]) begin
        pool_free_next[e] = 1'b0;
      end
    end
  end

  // LATE FREE
  // Released entries that were not held are free at the end of this cycle. A held entry
  // can only reach a zero count at the I3 drop or the replay read, so at most two are
  // freed late. Both entries come from registers, so their owner and count are selected
  // while dq_rid is on its way, and only one compare and one walk bit follow it.
  reg [RID_W-1:0] drop_rid;
  reg [SLOT_W-1:0] drop_slot;
  reg [HOLD_W-1:0] drop_count;
  reg drop_free;
  reg drop_orphan;
  reg [RID_W-1:0] read_rid;
  reg [SLOT_W-1:0] read_slot;
  reg [HOLD_W-1:0] read_count;
  reg read_free;
  reg read_orphan;

  always @(*) begin : p_late_pick
    integer p;
    reg drop_here;
    reg read_here;
    drop_rid    = {RID_W{1'b0}};
    drop_slot   = {SLOT_W{1'b0}};
    drop_count  = {HOLD_W{1'b0}};
    drop_free   = 1'b0;
    drop_orphan = 1'b0;
    read_rid    = {RID_W{1'b0}};
    read_slot   = {SLOT_W{1'b0}};
    read_count  = {HOLD_W{1'b0}};
    read_free   = 1'b0;
    read_orphan = 1'b0;
    for (p = 0; p < NUM_POOL; p = p + 1) begin
      drop_here   = (i3_entry_reg == p[POOL_W-1:0]);
      read_here   = (read_entry == p[POOL_W-1:0]);
      drop_rid    = drop_rid | (owner_rid_reg[p*RID_W+:RID_W] & {RID_W{drop_here}});
      drop_slot   = drop_slot | (owner_slot_reg[p*SLOT_W+:SLOT_W] & {SLOT_W{drop_here}});
      drop_count  = drop_count | (hold_count_reg[p*HOLD_W+:HOLD_W] & {HOLD_W{drop_here}});
      drop_free   = drop_free | (pool_free_reg[p] & drop_here);
      drop_orphan = drop_orphan | (orphan_reg[p] & drop_here);
      read_rid    = read_rid | (owner_rid_reg[p*RID_W+:RID_W] & {RID_W{read_here}});
      read_slot   = read_slot | (owner_slot_reg[p*SLOT_W+:SLOT_W] & {SLOT_W{read_here}});
      read_count  = read_count | (hold_count_reg[p*HOLD_W+:HOLD_W] & {HOLD_W{read_here}});
      read_free   = read_free | (pool_free_reg[p] & read_here);
      read_orphan = read_orphan | (orphan_reg[p] & read_here);
    end
  end

  // Early terms
  wire same_entry = (read_entry == i3_entry_reg);
  wire drop_also_read = replay_read && same_entry;
  wire read_also_drop = hold_drop && same_entry;
  wire [HOLD_W-1:0] drop_kept = drop_count - HOLD_ONE - {{(HOLD_W - 1) {1'b0}}, drop_also_read};
  wire [HOLD_W-1:0] read_kept = read_count - HOLD_ONE - {{(HOLD_W - 1) {1'b0}}, read_also_drop};
  wire drop_live = !drop_free && !drop_orphan;
  wire read_live = !read_free && !read_orphan;
  wire [SLOT_W-1:0] drop_distance = drop_slot - base_slot;
  wire [SLOT_W-1:0] read_distance = read_slot - base_slot;

  // Zero count
  wire drop_zero = (start_unowned && (i3_entry_reg == {POOL_W{1'b0}}))
                 ? (drop_kept == {HOLD_W{1'b1}}) : (drop_kept == {HOLD_W{1'b0}});
  wire read_zero = (start_unowned && (read_entry == {POOL_W{1'b0}}))
                 ? (read_kept == {HOLD_W{1'b1}}) : (read_kept == {HOLD_W{1'b0}});

  // Retire
  wire drop_retire = drop_orphan
                  || (dq_valid && drop_live && (drop_rid == dq_rid) && release_by_dist[drop_distance]);
  wire read_retire = read_orphan
                  || (dq_valid && read_live && (read_rid == dq_rid) && release_by_dist[read_distance]);

  // When both name one entry, the drop frees it and the read does not count it again.
  wire late_drop = hold_drop && (drop_count != {HOLD_W{1'b0}}) && drop_retire && drop_zero;
  wire late_read = replay_read && !read_also_drop && (read_count != {HOLD_W{1'b0}})
                && read_retire && read_zero;

  // FREE COUNT
  // Entries freed by this cycle's ack and by a last replay are added to free_count_reg one
  // cycle late, from registers, to keep the release walk and the hold scan off the counter.
  // The pool's free entries are free_total, which carries the late part.
  reg [COUNT_W-1:0] release_taken_reg;  // ack frees not yet in free_count_reg
  reg late_drop_reg;
  reg late_read_reg;

  assign free_total = free_count_reg + {{(FREE_W - COUNT_W) {1'b0}}, release_taken_reg}
                    + {{(FREE_W - 1) {1'b0}}, late_drop_reg} + {{(FREE_W - 1) {1'b0}}, late_read_reg};

  always @(*) begin
    free_count_next = free_count_reg + {{(FREE_W - COUNT_W) {1'b0}}, release_taken_reg};
    if (late_drop_reg) begin
      free_count_next = free_count_next + 1'b1;
    end
    if (late_read_reg) begin
      free_count_next = free_count_next + 1'b1;
    end
    if (rs_cancel_valid) begin
      free_count_next = free_count_next + 1'b1;
    end
    if (dq_commit_new) begin
      free_count_next = free_count_next - 1'b1;
    end
  end

  always @(posedge clk) begin : p_owner_write
    integer o;
    for (o = 0; o < NUM_POOL; o = o + 1) begin
      if (commit_select[o]) begin
        owner_rid_reg[o*RID_W+:RID_W]    <= dq_commit_rid;
        owner_slot_reg[o*SLOT_W+:SLOT_W] <= commit_slot;
      end
    end
  end

  // POOL OFFER
  // The request ahead may still take the previous offer, and the commit of this cycle takes
  // its entry at the end of it, so both are left out of the first choice. Entries that this
  // flit's own ack frees come second. The previous offer comes last and is usable only when
  // the request ahead does not commit, which the room flags account for.

  wire [POOL_W:0] free_first = first_set(pool_free_reg & ~offer_select & ~commit_select);
  wire [POOL_W:0] own_first = first_set(release_entry & ~held);
  wire offer_again = offer_valid_reg && !(dq_commit_new && (dq_commit_pool == dd_pool_idx));
  wire offer_early = free_first[POOL_W] || own_first[POOL_W];

  reg [POOL_W-1:0] offer_next;
  always @(*) begin
    if (free_first[POOL_W]) begin
      offer_next = free_first[POOL_W-1:0];
    end else if (own_first[POOL_W]) begin
      offer_next = own_first[POOL_W-1:0];
    end else begin
      offer_next = dd_pool_idx;
    end
  end

  // ANSWER REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      pool_free_reg     <= {NUM_POOL{1'b1}};
      orphan_reg        <= {NUM_POOL{1'b0}};
      hold_count_reg    <= {(NUM_POOL * HOLD_W) {1'b0}};
      free_count_reg    <= POOL_ALL;
      release_taken_reg <= {COUNT_W{1'b0}};
      late_drop_reg     <= 1'b0;
      late_read_reg     <= 1'b0;
      offer_valid_reg   <= 1'b0;
      dd_pool_idx       <= {POOL_W{1'b0}};
      dd_pool_ok        <= 1'b0;
      dd_pool_ok_taken  <= 1'b0;
      dd_ack_err        <= 1'b0;
      dd_class          <= CLASS_NEW;
    end else begin
      pool_free_reg     <= pool_free_next;
      orphan_reg        <= orphan_next;
      hold_count_reg    <= hold_count_next;
      free_count_reg    <= free_count_next;
      release_taken_reg <= release_taken;
      late_drop_reg     <= late_drop;
      late_read_reg     <= late_read;
      offer_valid_reg   <= offer_early || offer_again;
      dd_pool_idx       <= offer_next;
      dd_pool_ok        <= room_alone;
      dd_pool_ok_taken  <= room_taken;
      dd_ack_err        <= dq_valid && ack_err;
      dd_class          <= class_next;
    end
  end

  // REPLAY QUEUE AND READ-OUT
  wire [POOL_WORD_W-1:0] pool_rdata0;
  wire [POOL_WORD_W-1:0] pool_rdata1;

  rfa_dedupe_replay #(
      .RID_W       (RID_W),
      .POOL_W      (POOL_W),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .RPL_FREE_W  (RPL_FREE_W)
  ) u_replay (
      .clk             (clk),
      .rst_n           (rst_n),
      .dq_commit_replay(dq_commit_replay),
      .dq_commit_rid   (dq_commit_rid),
      .dq_commit_seq   (dq_commit_seq),
      .commit_entry    (i3_entry_reg),
      .replay_read     (replay_read),
      .read_entry      (read_entry),
      .pool_rdata0     (pool_rdata0),
      .pool_rdata1     (pool_rdata1),
      .dd_rpl_free     (dd_rpl_free),
      .dd_rpl_valid    (dd_rpl_valid),
      .dd_rpl_rid      (dd_rpl_rid),
      .dd_rpl_seq      (dd_rpl_seq),
      .dd_rpl_status   (dd_rpl_status),
      .dd_rpl_value    (dd_rpl_value),
      .rs_rpl_ready    (rs_rpl_ready),
      .dd_ce           (dd_ce),
      .dd_ue           (dd_ue),
      .dd_syndrome0    (dd_syndrome0),
      .dd_syndrome1    (dd_syndrome1),
      .dd_err_row      (dd_err_row)
  );

  // Replay reads take the port ahead of captures.
  assign dd_cap_ready = !replay_read;
  assign cap_fire = rs_cap_valid && dd_cap_ready;

  // POOL RAMS
  wire [ RFA_POOL_DATA_W-1:0] cap_word = {rs_cap_status, rs_cap_value};
  wire [RFA_POOL_CHECK_W-1:0] cap_check;

  rfa_secded_enc #(
      .DATA_W (RFA_POOL_DATA_W),
      .CHECK_W(RFA_POOL_CHECK_W)
  ) u_pool_enc (
      .data (cap_word),
      .check(cap_check)
  );

  wire pool_en = cap_fire || replay_read;
  wire [POOL_W-1:0] pool_addr = replay_read ? read_entry : rs_cap_pool;
  wire [POOL_WORD_W-1:0] pool_wdata = {cap_check, cap_word};

  rfa_ram_sp #(
      .DEPTH(NUM_POOL),
      .WIDTH(POOL_WORD_W)
  ) u_pool_ram0 (
      .clk  (clk),
      .en   (pool_en),
      .we   (cap_fire),
      .addr (pool_addr),
      .wdata(pool_wdata),
      .rdata(pool_rdata0)
  );

  rfa_ram_sp #(
      .DEPTH(NUM_POOL),
      .WIDTH(POOL_WORD_W)
  ) u_pool_ram1 (
      .clk  (clk),
      .en   (pool_en),
      .we   (cap_fire),
      .addr (pool_addr),
      .wdata(pool_wdata),
      .rdata(pool_rdata1)
  );

  // The base flag is read by the bound assertions only.
  wire unused_ok = &{1'b0, seq_is_base, rs_cancel_seq[SEQ_W-1:SLOT_W], rs_cap_seq[SEQ_W-1:SLOT_W]};

endmodule
