// Sequence windows of every requester, the response pool and replay.
module rfa_dedupe (
    input wire clk,
    input wire rst_n,

    // CLASSIFICATION FROM INGRESS
    input  wire       dq_valid,          // flit leaves I1, apply its ack and commits
    input  wire [6:0] dq_rid,
    input  wire [7:0] dq_seq,
    input  wire [7:0] dq_ack,
    input  wire       dq_ack_only,
    input  wire       dq_commit_new,
    input  wire       dq_commit_replay,
    output reg  [1:0] dd_class,
    output wire       dd_pool_ok,
    output wire [7:0] dd_pool_idx,
    output wire       dd_ack_err,
    output wire       dd_rpl_room,

    // CAPTURE AND CANCEL FROM RESP
    input  wire         rs_cap_valid,
    input  wire [  6:0] rs_cap_rid,
    input  wire [  7:0] rs_cap_seq,
    input  wire [  7:0] rs_cap_pool,
    input  wire [  2:0] rs_cap_status,
    input  wire [127:0] rs_cap_value,
    output wire         dd_cap_ready,
    input  wire         rs_cancel_valid,
    input  wire [  6:0] rs_cancel_rid,
    input  wire [  7:0] rs_cancel_seq,
    input  wire [  7:0] rs_cancel_pool,

    // REPLAY TO RESP
    output wire         dd_rpl_valid,
    output wire [  6:0] dd_rpl_rid,
    output wire [  7:0] dd_rpl_seq,
    output wire [  2:0] dd_rpl_status,
    output wire [127:0] dd_rpl_value,
    input  wire         rs_rpl_ready,

    // ERROR REPORTS
    output reg [1:0] dd_ce,         // per pool copy
    output reg [1:0] dd_ue,
    output reg [8:0] dd_syndrome0,
    output reg [8:0] dd_syndrome1,
    output reg [7:0] dd_err_row
);

  `include "rfa_defs.vh"

  localparam [1:0] CLASS_NEW = 2'd0;
  localparam [1:0] CLASS_MERGE = 2'd1;
  localparam [1:0] CLASS_REPLAY = 2'd2;
  localparam [1:0] CLASS_OUTSIDE = 2'd3;

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_IN_FLIGHT = 2'd1;
  localparam [1:0] SLOT_DONE = 2'd2;

  localparam integer SLOTS_W = RFA_WINDOW * 2;
  localparam integer POOL_WORD_W = RFA_POOL_DATA_W + RFA_POOL_CHECK_W;
  localparam integer REPLAY_REQ_W = RFA_RID_W + RFA_SEQ_W;
  localparam integer REPLAY_OUT_W = RFA_RID_W + RFA_SEQ_W + RFA_STATUS_W + RFA_VALUE_W;
  localparam integer REPLAY_DEPTH = 4;
  localparam integer REPLAY_OUT_DEPTH = 4;
  localparam [8:0] POOL_RESERVE = RFA_POOL_RESERVE[8:0];
  localparam [8:0] POOL_ALL = RFA_NUM_POOL[8:0];

  // WINDOW STATE
  reg     [  RFA_NUM_RID*RFA_SEQ_W-1:0] base_reg;
  reg     [    RFA_NUM_RID*SLOTS_W-1:0] slot_state_reg;
  reg     [  RFA_NUM_RID*RFA_SEQ_W-1:0] base_next;
  reg     [    RFA_NUM_RID*SLOTS_W-1:0] slot_state_next;

  // POOL OWNERS
  reg     [           RFA_NUM_POOL-1:0] pool_free_reg;
  reg     [ RFA_NUM_POOL*RFA_RID_W-1:0] owner_rid_reg;
  reg     [RFA_NUM_POOL*RFA_SLOT_W-1:0] owner_slot_reg;
  reg     [           RFA_NUM_POOL-1:0] pool_free_next;
  reg     [                        8:0] free_count_reg;
  reg     [                        8:0] free_count_next;
  reg     [                        7:0] pick_reg;
  reg                                   pick_valid_reg;

  // ACK RELEASE AND CLASSIFICATION
  wire    [              RFA_SEQ_W-1:0] cur_base = base_reg[dq_rid*RFA_SEQ_W+:RFA_SEQ_W];
  wire    [                SLOTS_W-1:0] cur_slots = slot_state_reg[dq_rid*SLOTS_W+:SLOTS_W];
  wire    [              RFA_SEQ_W-1:0] ack_dist = dq_ack - cur_base;
  wire                                  ack_live = (ack_dist != 8'd0) && !ack_dist[7];

  reg     [             RFA_WINDOW-1:0] release_mask;  // by slot index
  reg     [                        3:0] release_count;
  reg                                   release_run;
  reg     [                        2:0] walk_slot;
  reg     [                SLOTS_W-1:0] new_slots;
  integer                               k;

  always @(*) begin
    release_mask  = {RFA_WINDOW{1'b0}};
    release_count = 4'd0;
    release_run   = ack_live;
    walk_slot     = cur_base[2:0];
    for (k = 0; k < RFA_WINDOW; k = k + 1) begin
      walk_slot = cur_base[2:0] + k[2:0];
      if (release_run && (ack_dist > k[7:0]) && (cur_slots[walk_slot*2+:2] == SLOT_DONE)) begin
        release_mask[walk_slot] = 1'b1;
        release_count = release_count + 4'd1;
      end else begin
        release_run = 1'b0;
      end
    end
  end

  assign dd_ack_err = ack_live && (ack_dist > {4'd0, release_count});

  wire [RFA_SEQ_W-1:0] new_base = cur_base + {4'd0, release_count};
  wire [RFA_SEQ_W-1:0] seq_dist = dq_seq - new_base;
  wire [RFA_SLOT_W-1:0] seq_slot = dq_seq[RFA_SLOT_W-1:0];
  wire seq_released = release_mask[seq_slot];
  wire [1:0] seq_state = seq_released ? SLOT_FREE : cur_slots[seq_slot*2+:2];

  always @(*) begin
    if (seq_dist >= RFA_WINDOW[7:0]) begin
      dd_class = CLASS_OUTSIDE;
    end else begin
      case (seq_state)
        SLOT_IN_FLIGHT: dd_class = CLASS_MERGE;
        SLOT_DONE: dd_class = CLASS_REPLAY;
        default: dd_class = CLASS_NEW;
      endcase
    end
  end

  // Entries released by this ack count toward the reserve, but the pick was made a cycle
  // ahead, so an empty pool admits again only one cycle after entries come back.
  wire [8:0] free_after = free_count_reg + {5'd0, release_count};
  wire       seq_is_base = (seq_dist == 8'd0);

  assign dd_pool_ok  = pick_valid_reg && (seq_is_base || (free_after > POOL_RESERVE));
  assign dd_pool_idx = pick_reg;

  integer s;
  always @(*) begin
    new_slots = cur_slots;
    for (s = 0; s < RFA_WINDOW; s = s + 1) begin
      if (release_mask[s]) begin
        new_slots[s*2+:2] = SLOT_FREE;
      end
    end
    if (dq_commit_new && !dq_ack_only) begin
      new_slots[seq_slot*2+:2] = SLOT_IN_FLIGHT;
    end
  end

  // CAPTURE PORT
  wire cap_fire;
  wire replay_read;

  // WINDOW UPDATE
  always @(*) begin
    base_next       = base_reg;
    slot_state_next = slot_state_reg;

    if (dq_valid) begin
      base_next[dq_rid*RFA_SEQ_W+:RFA_SEQ_W]   = new_base;
      slot_state_next[dq_rid*SLOTS_W+:SLOTS_W] = new_slots;
    end

    if (cap_fire) begin
      slot_state_next[rs_cap_rid*SLOTS_W+rs_cap_seq[2:0]*2+:2] = SLOT_DONE;
    end

    if (rs_cancel_valid) begin
      slot_state_next[rs_cancel_rid*SLOTS_W+rs_cancel_seq[2:0]*2+:2] = SLOT_FREE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg       <= {(RFA_NUM_RID * RFA_SEQ_W) {1'b0}};
      slot_state_reg <= {(RFA_NUM_RID * SLOTS_W) {1'b0}};
    end else begin
      base_reg       <= base_next;
      slot_state_reg <= slot_state_next;
    end
  end

  // POOL RELEASE, CANCEL AND RESERVE
  wire    reserve = dq_commit_new;
  integer e;

  always @(*) begin
    pool_free_next = pool_free_reg;
    for (e = 0; e < RFA_NUM_POOL; e = e + 1) begin
      if (dq_valid && !pool_free_reg[e]
          && (owner_rid_reg[e*RFA_RID_W+:RFA_RID_W] == dq_rid)
          && release_mask[owner_slot_reg[e*RFA_SLOT_W+:RFA_SLOT_W]]) begin
        pool_free_next[e] = 1'b1;
      end
    end
    if (rs_cancel_valid) begin
      pool_free_next[rs_cancel_pool] = 1'b1;
    end
    if (reserve) begin
      pool_free_next[pick_reg] = 1'b0;
    end
  end

  always @(*) begin
    free_count_next = free_count_reg;
    if (dq_valid) begin
      free_count_next = free_count_next + {5'd0, release_count};
    end
    if (rs_cancel_valid) begin
      free_count_next = free_count_next + 9'd1;
    end
    if (reserve) begin
      free_count_next = free_count_next - 9'd1;
    end
  end

  always @(posedge clk) begin
    if (reserve) begin
      owner_rid_reg[pick_reg*RFA_RID_W+:RFA_RID_W]    <= dq_rid;
      owner_slot_reg[pick_reg*RFA_SLOT_W+:RFA_SLOT_W] <= seq_slot;
    end
  end

  // FREE-ENTRY PICK
  // The next pick excludes the current one, so it stays correct when the current one is
  // reserved this cycle, and it never waits on the late reserve decision.
  function [8:0] first_set;  // {found, index}
    input [RFA_NUM_POOL-1:0] vector;
    integer i;
    begin
      first_set = 9'd0;
      for (i = RFA_NUM_POOL - 1; i >= 0; i = i - 1) begin
        if (vector[i]) begin
          first_set = {1'b1, i[7:0]};
        end
      end
    end
  endfunction

  wire [RFA_NUM_POOL-1:0] pick_mask = pick_valid_reg ? ({{(RFA_NUM_POOL - 1) {1'b0}}, 1'b1} << pick_reg)
                                                     : {RFA_NUM_POOL{1'b0}};
  wire [8:0] candidate = first_set(pool_free_reg & ~pick_mask);

  always @(posedge clk) begin
    if (!rst_n) begin
      pool_free_reg  <= {RFA_NUM_POOL{1'b1}};
      free_count_reg <= POOL_ALL;
      pick_reg       <= 8'd0;
      pick_valid_reg <= 1'b0;
    end else begin
      pool_free_reg  <= pool_free_next;
      free_count_reg <= free_count_next;
      if (reserve || !pick_valid_reg) begin
        pick_reg       <= candidate[7:0];
        pick_valid_reg <= candidate[8];
      end
    end
  end

  // REPLAY REQUESTS
  wire [REPLAY_REQ_W-1:0] replay_head;
  wire replay_full;
  wire replay_empty;
  wire [2:0] replay_count;
  wire replay_issue;

  rfa_fifo #(
      .DEPTH(REPLAY_DEPTH),
      .WIDTH(REPLAY_REQ_W)
  ) u_replay_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dq_valid && dq_commit_replay),
      .push_data({dq_rid, dq_seq}),
      .pop      (replay_issue),
      .head     (replay_head),
      .full     (replay_full),
      .empty    (replay_empty),
      .count    (replay_count)
  );

  assign dd_rpl_room = !replay_full;

  // REPLAY READ (R0)
  // A replay whose slot was released or reused since it was queued is dropped, because the
  // requester has already acknowledged the response.
  wire [RFA_RID_W-1:0] head_rid = replay_head[REPLAY_REQ_W-1:RFA_SEQ_W];
  wire [RFA_SEQ_W-1:0] head_seq = replay_head[RFA_SEQ_W-1:0];
  wire [RFA_SEQ_W-1:0] head_base = base_reg[head_rid*RFA_SEQ_W+:RFA_SEQ_W];
  wire [SLOTS_W-1:0] head_slots = slot_state_reg[head_rid*SLOTS_W+:SLOTS_W];
  wire [RFA_SEQ_W-1:0] head_dist = head_seq - head_base;
  wire head_done = (head_dist < RFA_WINDOW[7:0]) && (head_slots[head_seq[2:0]*2+:2] == SLOT_DONE);

  reg [RFA_NUM_POOL-1:0] owner_match;
  integer m;
  always @(*) begin
    for (m = 0; m < RFA_NUM_POOL; m = m + 1) begin
      owner_match[m] = !pool_free_reg[m]
                    && (owner_rid_reg[m*RFA_RID_W+:RFA_RID_W] == head_rid)
                    && (owner_slot_reg[m*RFA_SLOT_W+:RFA_SLOT_W] == head_seq[2:0]);
    end
  end

  wire [8:0] match_entry = first_set(owner_match);

  reg r1_valid_reg;
  reg r2_valid_reg;
  reg [REPLAY_REQ_W-1:0] r1_req_reg;
  reg [REPLAY_REQ_W-1:0] r2_req_reg;
  reg [7:0] r1_row_reg;
  reg [7:0] r2_row_reg;
  wire [2:0] out_count;

  assign replay_issue = !replay_empty
                     && ({1'b0, out_count} + {3'd0, r1_valid_reg} + {3'd0, r2_valid_reg}
                         < REPLAY_OUT_DEPTH[3:0]);
  assign replay_read = replay_issue && head_done && match_entry[8];

  // Replay reads take the port ahead of captures. The ready does not wait for the owner
  // match, so a dropped replay costs one capture slot.
  assign dd_cap_ready = !replay_issue;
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
  wire [7:0] pool_addr = replay_read ? match_entry[7:0] : rs_cap_pool;
  wire [POOL_WORD_W-1:0] pool_wdata = {cap_check, cap_word};
  wire [POOL_WORD_W-1:0] pool_rdata0;
  wire [POOL_WORD_W-1:0] pool_rdata1;

  rfa_ram_sp #(
      .DEPTH(RFA_NUM_POOL),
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
      .DEPTH(RFA_NUM_POOL),
      .WIDTH(POOL_WORD_W)
  ) u_pool_ram1 (
      .clk  (clk),
      .en   (pool_en),
      .we   (cap_fire),
      .addr (pool_addr),
      .wdata(pool_wdata),
      .rdata(pool_rdata1)
  );

  // READ PIPE (R1, R2)
  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= replay_read;
      r2_valid_reg <= r1_valid_reg;
    end
  end

  always @(posedge clk) begin
    r1_req_reg <= replay_head;
    r1_row_reg <= match_entry[7:0];
    r2_req_reg <= r1_req_reg;
    r2_row_reg <= r1_row_reg;
  end

  // COPY SELECTION
  wire [RFA_POOL_DATA_W-1:0] fixed0;
  wire [RFA_POOL_DATA_W-1:0] fixed1;
  wire [RFA_POOL_CHECK_W-1:0] syndrome0;
  wire [RFA_POOL_CHECK_W-1:0] syndrome1;
  wire single0;
  wire single1;
  wire double0;
  wire double1;

  rfa_secded_dec #(
      .DATA_W (RFA_POOL_DATA_W),
      .CHECK_W(RFA_POOL_CHECK_W)
  ) u_pool_dec0 (
      .data_in   (pool_rdata0[RFA_POOL_DATA_W-1:0]),
      .check_in  (pool_rdata0[POOL_WORD_W-1:RFA_POOL_DATA_W]),
      .data_out  (fixed0),
      .syndrome  (syndrome0),
      .single_err(single0),
      .double_err(double0)
  );

  rfa_secded_dec #(
      .DATA_W (RFA_POOL_DATA_W),
      .CHECK_W(RFA_POOL_CHECK_W)
  ) u_pool_dec1 (
      .data_in   (pool_rdata1[RFA_POOL_DATA_W-1:0]),
      .check_in  (pool_rdata1[POOL_WORD_W-1:RFA_POOL_DATA_W]),
      .data_out  (fixed1),
      .syndrome  (syndrome1),
      .single_err(single1),
      .double_err(double1)
  );

  reg [RFA_POOL_DATA_W-1:0] chosen;
  always @(*) begin
    if (!double0) begin
      chosen = fixed0;
    end else if (!double1) begin
      chosen = fixed1;
    end else begin
      chosen = {RFA_ST_POISONED, {RFA_VALUE_W{1'b0}}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dd_ce <= 2'b00;
      dd_ue <= 2'b00;
    end else begin
      dd_ce <= {r2_valid_reg && single1, r2_valid_reg && single0};
      dd_ue <= {r2_valid_reg && double1, r2_valid_reg && double0};
    end
  end

  always @(posedge clk) begin
    dd_syndrome0 <= syndrome0;
    dd_syndrome1 <= syndrome1;
    dd_err_row   <= r2_row_reg;
  end

  // REPLAY OUTPUT
  wire [REPLAY_OUT_W-1:0] out_head;
  wire out_full;
  wire out_empty;

  rfa_fifo #(
      .DEPTH(REPLAY_OUT_DEPTH),
      .WIDTH(REPLAY_OUT_W)
  ) u_replay_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (r2_valid_reg),
      .push_data({r2_req_reg, chosen}),
      .pop      (dd_rpl_valid && rs_rpl_ready),
      .head     (out_head),
      .full     (out_full),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign dd_rpl_valid  = !out_empty;
  assign dd_rpl_rid    = out_head[REPLAY_OUT_W-1-:RFA_RID_W];
  assign dd_rpl_seq    = out_head[RFA_POOL_DATA_W+:RFA_SEQ_W];
  assign dd_rpl_status = out_head[RFA_VALUE_W+:RFA_STATUS_W];
  assign dd_rpl_value  = out_head[RFA_VALUE_W-1:0];

  // Counts and full flags are checked by the bound assertions only.
  wire unused_ok = &{1'b0, replay_count, out_full, rs_cancel_seq[7:3], rs_cap_seq[7:3]};

endmodule
