// Length of the released run in I1, and the pool room that it picks.
`include "rfa_widths.vh"
module rfa_dedupe_room #(
    parameter integer WINDOW       = `RFA_WINDOW,
    parameter integer NUM_POOL     = `RFA_NUM_POOL,
    parameter integer POOL_RESERVE = `RFA_POOL_RESERVE,
    parameter integer SLOT_W       = $clog2(WINDOW),       // derived, leave at default
    parameter integer COUNT_W      = $clog2(WINDOW + 1),   // derived, leave at default
    parameter integer FREE_W       = $clog2(NUM_POOL + 1)  // derived, leave at default
) (
    input  wire                  dq_valid,
    input  wire [    WINDOW-1:0] release_by_dist,  // run of released slots from the base
    input  wire [    WINDOW-1:0] held_slot,        // by slot index
    input  wire [    SLOT_W-1:0] base_slot,
    input  wire [`RFA_SEQ_W-1:0] ack_dist,
    input  wire [`RFA_SEQ_W-1:0] seq_from_base,
    input  wire [    FREE_W-1:0] free_total,
    input  wire                  dq_commit_new,
    output reg  [   COUNT_W-1:0] release_count,
    output reg  [   COUNT_W-1:0] release_taken,    // released and not held
    output reg                   ack_past_stop,
    output reg                   seq_outside,
    output reg                   seq_is_base,
    output wire                  room_alone,
    output wire                  room_taken
);

  localparam integer SEQ_W = `RFA_SEQ_W;
  localparam [SEQ_W-1:0] WINDOW_SEQ = WINDOW[SEQ_W-1:0];
  localparam [FREE_W:0] RESERVE_LIMIT = POOL_RESERVE[FREE_W:0];
  localparam [FREE_W:0] ROOM_ONE = {{FREE_W{1'b0}}, 1'b1};
  localparam [FREE_W:0] ROOM_TWO = ROOM_ONE + ROOM_ONE;

  // RELEASE STOP
  // The released run always starts at the base, so one stop bit marks its length. Values
  // that depend on the length are computed for every length beside the release walk, and
  // the stop bit picks one.
  reg [WINDOW:0] release_stop;

  always @(*) begin : p_release_stop
    integer d;
    release_stop[0] = !release_by_dist[0];
    for (d = 1; d < WINDOW; d = d + 1) begin
      release_stop[d] = release_by_dist[d-1] && !release_by_dist[d];
    end
    release_stop[WINDOW] = release_by_dist[WINDOW-1];
  end

  // PICKED BY THE STOP
  reg [WINDOW-1:0] held_by_dist;
  reg [(WINDOW+1)*COUNT_W-1:0] taken_at_stop;  // unheld slots in a run of each length

  always @(*) begin : p_by_stop
    integer d;
    reg [SLOT_W-1:0] slot;
    reg [SEQ_W-1:0] distance;
    taken_at_stop = {((WINDOW + 1) * COUNT_W) {1'b0}};
    for (d = 0; d < WINDOW; d = d + 1) begin
      slot = base_slot + d[SLOT_W-1:0];
      held_by_dist[d] = held_slot[slot];
      taken_at_stop[(d+1)*COUNT_W+:COUNT_W] = taken_at_stop[d*COUNT_W+:COUNT_W]
          + {{(COUNT_W - 1) {1'b0}}, dq_valid && !held_by_dist[d]};
    end

    release_count = {COUNT_W{1'b0}};
    release_taken = {COUNT_W{1'b0}};
    ack_past_stop = 1'b0;
    seq_outside   = 1'b0;
    seq_is_base   = 1'b0;
    for (d = 0; d <= WINDOW; d = d + 1) begin
      distance = seq_from_base - d[SEQ_W-1:0];
      release_count = release_count | (d[COUNT_W-1:0] & {COUNT_W{release_stop[d]}});
      release_taken = release_taken
          | (taken_at_stop[d*COUNT_W+:COUNT_W] & {COUNT_W{release_stop[d]}});
      ack_past_stop = ack_past_stop || (release_stop[d] && (ack_dist > d[SEQ_W-1:0]));
      seq_outside = seq_outside || (release_stop[d] && (distance >= WINDOW_SEQ));
      seq_is_base = seq_is_base || (release_stop[d] && (distance == {SEQ_W{1'b0}}));
    end
  end

  // POOL ROOM
  // The room counts the free entries and those this flit's ack frees, less the entry
  // committed in this cycle, and a held entry that the ack releases is left out. Each
  // compare is made for every count the ack can free, and the stop picks one.
  wire [FREE_W:0] room_base = {1'b0, free_total} - {{FREE_W{1'b0}}, dq_commit_new};

  reg [WINDOW:0] alone_base_at;  // by the count the ack frees
  reg [WINDOW:0] alone_other_at;
  reg [WINDOW:0] taken_base_at;
  reg [WINDOW:0] taken_other_at;
  reg [3:0] room_at_stop;  // alone and taken, at the base and elsewhere

  always @(*) begin : p_room
    integer t;
    integer d;
    reg [FREE_W:0] room;
    reg [COUNT_W-1:0] taken;
    for (t = 0; t <= WINDOW; t = t + 1) begin
      room = room_base + t[FREE_W:0];
      alone_base_at[t] = room >= ROOM_ONE;
      alone_other_at[t] = room > RESERVE_LIMIT;
      taken_base_at[t] = room >= ROOM_TWO;
      taken_other_at[t] = room > RESERVE_LIMIT + ROOM_ONE;
    end

    room_at_stop = 4'b0000;
    for (d = 0; d <= WINDOW; d = d + 1) begin
      taken = taken_at_stop[d*COUNT_W+:COUNT_W];
      room_at_stop = room_at_stop | ({4{release_stop[d]}} & {
        alone_base_at[taken], alone_other_at[taken], taken_base_at[taken], taken_other_at[taken]
      });
    end
  end

  assign room_alone = seq_is_base ? room_at_stop[3] : room_at_stop[2];
  assign room_taken = seq_is_base ? room_at_stop[1] : room_at_stop[0];

endmodule
