// Issue eligibility, same-granule history and the age-ordered picks of the tracker.
`include "rfa_widths.vh"

module rfa_tracker_pick #(
    parameter integer NUM_ENTRY = `RFA_NUM_TRK,
    parameter integer ENTRY_W   = $clog2(NUM_ENTRY),
    parameter integer NUM_GRAN  = `RFA_VALUE_W / `RFA_GRAN_W,
    parameter integer OFFSET_W  = `RFA_ADDR_W - `RFA_LINE_W,
    parameter integer ASK_W     = 2
) (
    input wire clk,
    input wire rst_n,

    // ENTRIES
    input wire                             alloc_valid,
    input wire [              ENTRY_W-1:0] alloc_entry,
    input wire [            NUM_ENTRY-1:0] en_valid_reg,
    input wire [            NUM_ENTRY-1:0] en_head_reg,
    input wire [            NUM_ENTRY-1:0] en_tail_reg,
    input wire [    NUM_ENTRY*ENTRY_W-1:0] en_chain_reg,
    input wire [    NUM_ENTRY*ENTRY_W-1:0] en_next_reg,
    input wire [ NUM_ENTRY*`RFA_OPC_W-1:0] en_opc_reg,
    input wire [NUM_ENTRY*`RFA_SIZE_W-1:0] en_size_reg,
    input wire [   NUM_ENTRY*OFFSET_W-1:0] en_offset_reg,
    input wire [ NUM_ENTRY*`RFA_RID_W-1:0] en_rid_reg,
    input wire [ NUM_ENTRY*`RFA_SEQ_W-1:0] en_seq_reg,
    input wire [NUM_ENTRY*`RFA_POOL_W-1:0] en_pool_reg,

    // CHAINS
    input wire [NUM_ENTRY-1:0] chain_issue_ok,
    input wire [NUM_ENTRY*ASK_W-1:0] chain_ask,

    // ISSUE LIMITS FROM THE CACHE (S3)
    input wire [`RFA_NUM_BANK-1:0] ca_rd_ok,
    input wire [`RFA_NUM_BANK-1:0] ca_wr_ok_int,
    input wire [`RFA_NUM_BANK-1:0] ca_wr_ok_fp,
    input wire                     ca_cmp_ok_int,
    input wire                     ca_cmp_ok_fp,

    // ISSUE PICK
    output wire                   pick_valid,
    output wire [  NUM_ENTRY-1:0] pick_grant,
    output wire [    ENTRY_W-1:0] pick_entry,
    output reg  [    ENTRY_W-1:0] pick_chain,
    output reg                    pick_is_tail,
    output reg  [    ENTRY_W-1:0] pick_successor,
    output wire [   NUM_GRAN-1:0] pick_skip_read,
    output reg  [ `RFA_OPC_W-1:0] pick_opc,
    output reg  [`RFA_SIZE_W-1:0] pick_size,
    output reg  [   OFFSET_W-1:0] pick_offset,
    output reg  [ `RFA_RID_W-1:0] pick_rid,
    output reg  [ `RFA_SEQ_W-1:0] pick_seq,
    output reg  [`RFA_POOL_W-1:0] pick_pool,

    // MISS AND SET PRESSURE PICKS
    input  wire               miss_last_valid,   // the miss shown in the last cycle
    input  wire [ENTRY_W-1:0] miss_last_chain,
    output wire               miss_pick_valid,
    output reg  [ENTRY_W-1:0] miss_pick_chain,
    output wire               miss_other_valid,  // the pick if the cache took that miss
    output reg  [ENTRY_W-1:0] miss_other_chain,
    output wire               wait_pick_valid,
    output reg  [ENTRY_W-1:0] wait_pick_chain,
    output wire               yield_pick_any,
    output reg  [ENTRY_W-1:0] yield_pick_chain,

    // OLDEST READY HEAD HELD BACK BY THE BANKS, ONE CYCLE LATER
    output reg                     claim_valid_reg,
    output reg [      ENTRY_W-1:0] claim_entry_reg,
    output reg [`RFA_NUM_BANK-1:0] claim_mask_reg,
    output reg                     claim_fp_reg
);

  `include "rfa_defs.vh"

  localparam integer N = NUM_ENTRY;
  localparam integer IW = ENTRY_W;
  localparam integer HIST = 5;  // issue history depth for the same-granule rules

  // Chain requests other than issue
  localparam [ASK_W-1:0] ASK_LINE = 2'd1;
  localparam [ASK_W-1:0] ASK_WAIT = 2'd2;
  localparam [ASK_W-1:0] ASK_YIELD = 2'd3;

  // Operation fields
  localparam integer BANK_LSB = OFFSET_W - RFA_BANK_W;
  localparam integer MASK_W = RFA_NUM_BANK;
  localparam [MASK_W-1:0] MASK_ONE = {{(MASK_W - 1) {1'b0}}, 1'b1};
  localparam integer GRAN_LO = 0;
  localparam integer GRAN_HI = 1;

  // INDEX ENCODERS
  // A one-hot vector is encoded by OR, which is shallower than a priority chain. Two set
  // bits would give a mix of both indices, so it only gets vectors with at most one set.
  function [IW-1:0] encode;
    input [N-1:0] onehot;
    integer bit_index;
    begin
      encode = {IW{1'b0}};
      for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
        encode = encode | ({IW{onehot[bit_index]}} & bit_index[IW-1:0]);
      end
    end
  endfunction

  // ISSUE HISTORY
  reg [   HIST-1:0] hist_valid_reg;
  reg [HIST*IW-1:0] hist_chain_reg;
  reg [HIST*MASK_W-1:0] hist_mask_reg;
  reg [   HIST-1:0] hist_fp_reg;
  reg [   HIST-1:0] hist_minmax_reg;

  // PER-ENTRY OPERATION SHAPE
  reg [N*MASK_W-1:0] en_mask;
  reg [N*MASK_W-1:0] en_lo_mask;
  reg [N*MASK_W-1:0] en_hi_mask;
  reg [  N-1:0] en_wide;
  reg [  N-1:0] en_fp;
  reg [  N-1:0] en_minmax;

  always @(*) begin : operation_shape
    integer e;
    reg [RFA_OPC_W-1:0] entry_opc;
    for (e = 0; e < N; e = e + 1) begin
      en_wide[e] = (en_size_reg[e*RFA_SIZE_W+:RFA_SIZE_W] == RFA_SIZE_128);
      entry_opc = en_opc_reg[e*RFA_OPC_W+:RFA_OPC_W];
      en_fp[e] = (entry_opc == RFA_OP_FADD);
      en_minmax[e] = (entry_opc == RFA_OP_SMIN) || (entry_opc == RFA_OP_SMAX)
          || (entry_opc == RFA_OP_UMIN) || (entry_opc == RFA_OP_UMAX);
      en_lo_mask[e*MASK_W+:MASK_W] = MASK_ONE << en_offset_reg[e*OFFSET_W+BANK_LSB+:RFA_BANK_W];
      en_hi_mask[e*MASK_W+:MASK_W] = en_wide[e]
          ? (MASK_ONE << {en_offset_reg[e*OFFSET_W+BANK_LSB+1+:RFA_BANK_W-1], 1'b1})
          : {MASK_W{1'b0}};
      en_mask[e*MASK_W+:MASK_W] = en_lo_mask[e*MASK_W+:MASK_W] | en_hi_mask[e*MASK_W+:MASK_W];
    end
  end

  // ISSUE ELIGIBILITY
  reg [    N-1:0] ready_request;  // eligible but for the bank and result slots
  reg [    N-1:0] issue_request;
  reg [    N-1:0] miss_request;
  reg [    N-1:0] miss_other_request;
  reg [    N-1:0] wait_request;
  reg [    N-1:0] yield_request;
  reg [    N-1:0] skip_lo;
  reg [    N-1:0] skip_hi;
  reg [    N-1:0] gap_block;
  reg             match_lo;
  reg             match_hi;
  reg             read_ok;
  reg             write_ok;
  reg             done_ok;
  reg             head_ok;
  reg             room_ok;
  reg [ASK_W-1:0] entry_ask;

  always @(*) begin : issue_eligibility
    integer e;
    integer k;
    // Both completion flags carry the completion-queue room, so either flag stands for
    // it. A head kept back by its result slot alone must still be reported, because an
    // FADD run takes the integer slot in every pick.
    room_ok = ca_cmp_ok_int || ca_cmp_ok_fp;
    for (e = 0; e < N; e = e + 1) begin
      skip_lo[e]   = 1'b0;
      skip_hi[e]   = 1'b0;
      gap_block[e] = 1'b0;
      for (k = 0; k < HIST; k = k + 1) begin
        match_lo = hist_valid_reg[k] && (hist_chain_reg[k*IW+:IW] == en_chain_reg[e*IW+:IW])
            && |(hist_mask_reg[k*MASK_W+:MASK_W] & en_lo_mask[e*MASK_W+:MASK_W]);
        match_hi = hist_valid_reg[k] && (hist_chain_reg[k*IW+:IW] == en_chain_reg[e*IW+:IW])
            && |(hist_mask_reg[k*MASK_W+:MASK_W] & en_hi_mask[e*MASK_W+:MASK_W]);
        skip_lo[e] = skip_lo[e] || match_lo;
        skip_hi[e] = skip_hi[e] || match_hi;
        // FADD results forward only from four cycles on, min and max from two
        if ((match_lo || match_hi) && (k < 3) && hist_fp_reg[k]) begin
          gap_block[e] = 1'b1;
        end
        if ((match_lo || match_hi) && (k == 0) && hist_minmax_reg[k]) begin
          gap_block[e] = 1'b1;
        end
      end

      read_ok = (skip_lo[e] || |(ca_rd_ok & en_lo_mask[e*MASK_W+:MASK_W]))
          && (!en_wide[e] || skip_hi[e] || |(ca_rd_ok & en_hi_mask[e*MASK_W+:MASK_W]));
      write_ok = en_fp[e] ? &(ca_wr_ok_fp | ~en_mask[e*MASK_W+:MASK_W])
          : &(ca_wr_ok_int | ~en_mask[e*MASK_W+:MASK_W]);
      done_ok = en_fp[e] ? ca_cmp_ok_fp : ca_cmp_ok_int;

      head_ok = en_valid_reg[e] && en_head_reg[e] && chain_issue_ok[en_chain_reg[e*IW+:IW]]
          && !gap_block[e];
      ready_request[e] = head_ok && room_ok;
      issue_request[e] = head_ok && done_ok && read_ok && write_ok;
      entry_ask = chain_ask[en_chain_reg[e*IW+:IW]*ASK_W+:ASK_W];
      miss_request[e] = en_valid_reg[e] && en_head_reg[e] && (entry_ask == ASK_LINE);
      miss_other_request[e] = miss_request[e]
          && !(miss_last_valid && (en_chain_reg[e*IW+:IW] == miss_last_chain));
      wait_request[e] = en_valid_reg[e] && en_head_reg[e] && (entry_ask == ASK_WAIT);
      yield_request[e] = en_valid_reg[e] && en_head_reg[e] && (entry_ask == ASK_YIELD);
    end
  end

  // AGE MATRIX
  wire [N-1:0] issue_grant;
  wire [N-1:0] miss_grant;
  wire [N-1:0] miss_other_grant;
  wire [N-1:0] wait_grant;
  wire [N-1:0] yield_grant;
  wire [N-1:0] ready_grant;

  rfa_tracker_age #(
      .NUM_ENTRY(NUM_ENTRY),
      .ENTRY_W  (ENTRY_W)
  ) u_age (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (alloc_valid),
      .alloc_entry       (alloc_entry),
      .entry_valid       (en_valid_reg),
      .issue_request     (issue_request),
      .miss_request      (miss_request),
      .miss_other_request(miss_other_request),
      .wait_request      (wait_request),
      .yield_request     (yield_request),
      .ready_request     (ready_request),
      .issue_grant       (issue_grant),
      .miss_grant        (miss_grant),
      .miss_other_grant  (miss_other_grant),
      .wait_grant        (wait_grant),
      .yield_grant       (yield_grant),
      .ready_grant       (ready_grant)
  );

  // PICK
  assign pick_valid = |issue_grant;
  assign pick_grant = issue_grant;
  assign pick_entry = encode(issue_grant);
  assign miss_pick_valid = |miss_grant;
  assign miss_other_valid = |miss_other_grant;
  assign wait_pick_valid = |wait_grant;
  assign yield_pick_any = |yield_grant;
  wire              claim_valid = |(ready_grant & ~issue_request);

  // PICKED FIELDS
  // The grants are one-hot, so the picked fields are selected by AND-OR.
  reg               pick_skip_lo;
  reg               pick_skip_hi;
  reg               pick_wide;
  reg               pick_fp;
  reg               pick_minmax;
  reg  [MASK_W-1:0] pick_mask;
  reg  [MASK_W-1:0] claim_mask;
  reg               claim_fp;

  always @(*) begin : picked_fields
    integer e;
    pick_chain = {IW{1'b0}};
    pick_is_tail = 1'b0;
    pick_successor = {IW{1'b0}};
    pick_skip_lo = 1'b0;
    pick_skip_hi = 1'b0;
    pick_wide = 1'b0;
    pick_fp = 1'b0;
    pick_minmax = 1'b0;
    pick_mask = {MASK_W{1'b0}};
    pick_opc = {RFA_OPC_W{1'b0}};
    pick_size = {RFA_SIZE_W{1'b0}};
    pick_offset = {OFFSET_W{1'b0}};
    pick_rid = {RFA_RID_W{1'b0}};
    pick_seq = {RFA_SEQ_W{1'b0}};
    pick_pool = {RFA_POOL_W{1'b0}};
    miss_pick_chain = {IW{1'b0}};
    miss_other_chain = {IW{1'b0}};
    wait_pick_chain = {IW{1'b0}};
    yield_pick_chain = {IW{1'b0}};
    claim_mask = {MASK_W{1'b0}};
    claim_fp = 1'b0;
    for (e = 0; e < N; e = e + 1) begin
      pick_chain = pick_chain | ({IW{issue_grant[e]}} & en_chain_reg[e*IW+:IW]);
      pick_is_tail = pick_is_tail | (issue_grant[e] & en_tail_reg[e]);
      pick_successor = pick_successor | ({IW{issue_grant[e]}} & en_next_reg[e*IW+:IW]);
      pick_skip_lo = pick_skip_lo | (issue_grant[e] & skip_lo[e]);
      pick_skip_hi = pick_skip_hi | (issue_grant[e] & skip_hi[e]);
      pick_wide = pick_wide | (issue_grant[e] & en_wide[e]);
      pick_fp = pick_fp | (issue_grant[e] & en_fp[e]);
      pick_minmax = pick_minmax | (issue_grant[e] & en_minmax[e]);
      pick_mask = pick_mask | ({MASK_W{issue_grant[e]}} & en_mask[e*MASK_W+:MASK_W]);
      pick_opc = pick_opc | ({RFA_OPC_W{issue_grant[e]}} & en_opc_reg[e*RFA_OPC_W+:RFA_OPC_W]);
      pick_size = pick_size
          | ({RFA_SIZE_W{issue_grant[e]}} & en_size_reg[e*RFA_SIZE_W+:RFA_SIZE_W]);
      pick_offset = pick_offset
          | ({OFFSET_W{issue_grant[e]}} & en_offset_reg[e*OFFSET_W+:OFFSET_W]);
      pick_rid = pick_rid | ({RFA_RID_W{issue_grant[e]}} & en_rid_reg[e*RFA_RID_W+:RFA_RID_W]);
      pick_seq = pick_seq | ({RFA_SEQ_W{issue_grant[e]}} & en_seq_reg[e*RFA_SEQ_W+:RFA_SEQ_W]);
      pick_pool = pick_pool
          | ({RFA_POOL_W{issue_grant[e]}} & en_pool_reg[e*RFA_POOL_W+:RFA_POOL_W]);
      miss_pick_chain = miss_pick_chain | ({IW{miss_grant[e]}} & en_chain_reg[e*IW+:IW]);
      miss_other_chain = miss_other_chain | ({IW{miss_other_grant[e]}} & en_chain_reg[e*IW+:IW]);
      wait_pick_chain = wait_pick_chain | ({IW{wait_grant[e]}} & en_chain_reg[e*IW+:IW]);
      yield_pick_chain = yield_pick_chain | ({IW{yield_grant[e]}} & en_chain_reg[e*IW+:IW]);
      claim_mask = claim_mask | ({MASK_W{ready_grant[e]}} & en_mask[e*MASK_W+:MASK_W]);
      claim_fp = claim_fp | (ready_grant[e] & en_fp[e]);
    end
  end

  assign pick_skip_read[GRAN_LO] = pick_skip_lo;
  assign pick_skip_read[GRAN_HI] = pick_skip_hi && pick_wide;

  // HISTORY AND CLAIM REGISTERS
  // The claim leaves as a register, so the limits never run through the fifth age pick
  // into the cache in one cycle. Both completion flags are low when the queue is short of
  // room, and also in the pick six cycles after an integer hold if an FADD took the
  // integer slot. The claim is kept through such a pick so that the run of claims that
  // the cache counts is not broken.
  always @(posedge clk) begin
    if (!rst_n) begin
      hist_valid_reg  <= {HIST{1'b0}};
      claim_valid_reg <= 1'b0;
    end else begin
      hist_valid_reg <= {hist_valid_reg[HIST-2:0], pick_valid};
      if (room_ok) begin
        claim_valid_reg <= claim_valid;
      end
    end
    if (room_ok) begin
      claim_entry_reg <= encode(ready_grant);
      claim_mask_reg  <= claim_mask;
      claim_fp_reg    <= claim_fp;
    end
    hist_chain_reg <= {hist_chain_reg[(HIST-1)*IW-1:0], pick_chain};
    hist_mask_reg <= {hist_mask_reg[(HIST-1)*MASK_W-1:0], pick_mask};
    hist_fp_reg <= {hist_fp_reg[HIST-2:0], pick_fp};
    hist_minmax_reg <= {hist_minmax_reg[HIST-2:0], pick_minmax};
  end

endmodule
