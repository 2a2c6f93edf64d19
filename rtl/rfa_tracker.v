// Tracker entries, per-line chains and age-ordered issue to the cache pipeline.
`include "rfa_widths.vh"

module rfa_tracker #(
    parameter integer NUM_ENTRY   = `RFA_NUM_TRK,
    parameter integer ENTRY_W     = $clog2(NUM_ENTRY),
    parameter integer WAY_STATE_W = 3,
    parameter integer NUM_EVENT   = 3,                           // FILL_DONE, LOST, WRITE
    parameter integer NUM_HOLD    = 2,                           // snoop match, yield taken
    parameter integer NUM_GRAN    = `RFA_VALUE_W / `RFA_GRAN_W,
    parameter integer OFFSET_W    = `RFA_ADDR_W - `RFA_LINE_W
) (
    input wire clk,
    input wire rst_n,

    // LINE LOOKUP (I1)
    input wire                   lk_valid,
    input wire [`RFA_LINE_W-1:0] lk_line,

    // LOOKUP RECORD OF THE CACHE (I3)
    input wire                   ca_lk_hit,
    input wire [ `RFA_SET_W-1:0] ca_lk_set,
    input wire [ `RFA_WAY_W-1:0] ca_lk_way,
    input wire [WAY_STATE_W-1:0] ca_lk_state,

    // ADMISSION (I2) AND ALLOCATION (I3)
    input  wire                   lk_admit,
    output wire                   tr_alloc_ok,      // one entry and chain slot free
    output wire                   tr_alloc_two_ok,  // two of each
    input  wire                   al_valid,
    input  wire [ `RFA_RID_W-1:0] al_rid,
    input  wire [ `RFA_SEQ_W-1:0] al_seq,
    input  wire [ `RFA_OPC_W-1:0] al_opc,
    input  wire [`RFA_SIZE_W-1:0] al_size,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`RFA_ADDR_W-1:0] al_addr,          // offset kept, line from the lookup
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`RFA_OPND_W-1:0] al_opnd,
    input  wire [`RFA_POOL_W-1:0] al_pool,

    // ISSUE LIMITS FROM THE CACHE (S3)
    input wire [`RFA_NUM_BANK-1:0] ca_rd_ok,
    input wire [`RFA_NUM_BANK-1:0] ca_wr_ok_int,
    input wire [`RFA_NUM_BANK-1:0] ca_wr_ok_fp,
    input wire                     ca_cmp_ok_int,
    input wire                     ca_cmp_ok_fp,

    // BANK CLAIM (S4)
    output wire                     tr_claim_valid,
    output wire [      ENTRY_W-1:0] tr_claim_entry,
    output wire [`RFA_NUM_BANK-1:0] tr_claim_mask,
    output wire                     tr_claim_fp,

    // ISSUE REGISTER (S4)
    output wire                   is_valid,
    output wire [    ENTRY_W-1:0] is_entry,
    output wire [ `RFA_SET_W-1:0] is_set,
    output wire [ `RFA_WAY_W-1:0] is_way,
    output wire [`RFA_BANK_W-1:0] is_bank,
    output wire [   NUM_GRAN-1:0] is_skip_read,
    output wire [ `RFA_OPC_W-1:0] is_opc,
    output wire [`RFA_SIZE_W-1:0] is_size,
    output wire [   OFFSET_W-1:0] is_offset,
    output wire [ `RFA_RID_W-1:0] is_rid,
    output wire [ `RFA_SEQ_W-1:0] is_seq,
    output wire [`RFA_POOL_W-1:0] is_pool,

    // OPERANDS (S7)
    output wire                   op_valid,
    output wire [`RFA_OPND_W-1:0] op_opnd,
    output wire                   op_dbe,

    // ENTRY FREE
    input wire               rs_free_valid,
    input wire [ENTRY_W-1:0] rs_free_entry,

    // MISS REQUEST
    output wire                    tr_miss_valid,
    output wire [ `RFA_LINE_W-1:0] tr_miss_line,
    output wire                    tr_miss_new,
    input  wire [`RFA_NUM_SET-1:0] ca_set_usable,
    input  wire                    ca_miss_ack,
    input  wire [  `RFA_SET_W-1:0] ca_miss_set,
    input  wire [  `RFA_WAY_W-1:0] ca_miss_way,

    // SET PRESSURE
    output wire                  tr_press_valid,
    output wire [`RFA_SET_W-1:0] tr_press_set,
    output wire [`RFA_WAY_W-1:0] tr_press_way,

    // READ-OUT SET
    input  wire [`RFA_SET_W-1:0] co_rdo_set,
    output wire                  tr_rdo_wait,

    // CACHE EVENTS, ONE CHANNEL PER KIND
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_EVENT-1:0] ca_ev_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_EVENT*`RFA_SET_W-1:0] ca_ev_set,  // the WRITE channel is for rfa_sync
    input wire [NUM_EVENT*`RFA_WAY_W-1:0] ca_ev_way,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire ca_ev_lost_yield,  // the LOST read-out was a yield, the way is gone

    // CHAIN END
    output wire                  tr_chain_end_valid,
    output wire [`RFA_SET_W-1:0] tr_chain_end_set,
    output wire [`RFA_WAY_W-1:0] tr_chain_end_way,

    // SNOOP AND YIELD HOLD
    input  wire [           NUM_HOLD-1:0] ca_hold_valid,       // [0] snoop match, [1] yield taken
    input  wire [NUM_HOLD*`RFA_SET_W-1:0] ca_hold_set,
    input  wire [NUM_HOLD*`RFA_WAY_W-1:0] ca_hold_way,
    input  wire                           co_hold_valid,
    input  wire [         `RFA_SET_W-1:0] co_hold_set,
    input  wire [         `RFA_WAY_W-1:0] co_hold_way,
    output wire                           tr_hold_done_valid,
    output wire [         `RFA_SET_W-1:0] tr_hold_done_set,
    output wire [         `RFA_WAY_W-1:0] tr_hold_done_way,

    // MISS TIMEOUT
    input  wire                   co_tmo_valid,
    input  wire [ `RFA_SET_W-1:0] co_tmo_set,
    input  wire [ `RFA_WAY_W-1:0] co_tmo_way,
    output wire                   tr_tret_valid,
    output wire [    ENTRY_W-1:0] tr_tret_entry,
    output wire [ `RFA_RID_W-1:0] tr_tret_rid,
    output wire [ `RFA_SEQ_W-1:0] tr_tret_seq,
    output wire [`RFA_POOL_W-1:0] tr_tret_pool,
    input  wire                   rs_tret_ready,

    // OPERAND RAM ERRORS
    output wire                         tr_ce,
    output wire                         tr_ue,
    output wire [`RFA_OPND_CHECK_W-1:0] tr_err_syndrome,
    output wire [          ENTRY_W-1:0] tr_err_row
);

  `include "rfa_defs.vh"

  localparam integer N = NUM_ENTRY;
  localparam integer IW = ENTRY_W;
  localparam integer SW = RFA_SET_W;
  localparam integer WW = RFA_WAY_W;
  localparam integer BANK_LSB = OFFSET_W - RFA_BANK_W;
  localparam integer ASK_W = 2;  // chain request code of rfa_tracker_chain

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

  // ENTRY STATE
  reg  [           N-1:0] en_valid_reg;
  reg  [           N-1:0] en_head_reg;
  reg  [           N-1:0] en_queued_reg;
  reg  [           N-1:0] en_tail_reg;  // youngest queued entry of its chain
  reg  [           N-1:0] en_tret_reg;
  reg  [        N*IW-1:0] en_chain_reg;
  reg  [        N*IW-1:0] en_next_reg;
  reg  [ N*RFA_RID_W-1:0] en_rid_reg;
  reg  [ N*RFA_SEQ_W-1:0] en_seq_reg;
  reg  [N*RFA_POOL_W-1:0] en_pool_reg;
  reg  [ N*RFA_OPC_W-1:0] en_opc_reg;
  reg  [N*RFA_SIZE_W-1:0] en_size_reg;
  reg  [  N*OFFSET_W-1:0] en_offset_reg;

  reg  [           N-1:0] en_valid_next;
  reg  [           N-1:0] en_head_next;
  reg  [           N-1:0] en_queued_next;
  reg  [           N-1:0] en_tail_next;
  reg  [           N-1:0] en_tret_next;
  reg  [        N*IW-1:0] en_chain_next;
  reg  [        N*IW-1:0] en_next_next;

  // ALLOCATION ROOM
  reg  [          IW-1:0] entry_pick_reg;  // entry of the next I3 allocation
  reg                     alloc_ok_reg;
  reg                     alloc_two_ok_reg;

  // ISSUE REGISTER
  reg                     is_valid_reg;
  reg  [          IW-1:0] is_entry_reg;
  reg  [          SW-1:0] is_set_reg;
  reg  [          WW-1:0] is_way_reg;
  reg  [    NUM_GRAN-1:0] is_skip_read_reg;
  reg  [   RFA_OPC_W-1:0] is_opc_reg;
  reg  [  RFA_SIZE_W-1:0] is_size_reg;
  reg  [    OFFSET_W-1:0] is_offset_reg;
  reg  [   RFA_RID_W-1:0] is_rid_reg;
  reg  [   RFA_SEQ_W-1:0] is_seq_reg;
  reg  [  RFA_POOL_W-1:0] is_pool_reg;

  // TIMEOUT RETRY REGISTER
  reg                     tret_valid_reg;
  reg  [          IW-1:0] tret_entry_reg;
  reg  [   RFA_RID_W-1:0] tret_rid_reg;
  reg  [   RFA_SEQ_W-1:0] tret_seq_reg;
  reg  [  RFA_POOL_W-1:0] tret_pool_reg;

  wire                    alloc = al_valid;

  // CHAIN TABLE
  wire                    chain_avail_one;
  wire                    chain_avail_two;
  wire [          IW-1:0] alloc_chain;
  wire                    alloc_is_head;
  wire [          IW-1:0] link_tail;
  wire                    link_behind;
  wire                    pick_valid;
  wire [           N-1:0] pick_grant;
  wire [          IW-1:0] pick_entry;
  wire [          IW-1:0] pick_chain;
  wire                    pick_is_tail;
  wire [          SW-1:0] pick_set;
  wire [          WW-1:0] pick_way;
  wire [           N-1:0] chain_issue_ok;
  wire [     N*ASK_W-1:0] chain_ask;
  wire                    miss_pick_valid;
  wire [          IW-1:0] miss_pick_chain;
  wire                    miss_other_valid;
  wire [          IW-1:0] miss_other_chain;
  wire                    miss_last_valid;
  wire [          IW-1:0] miss_last_chain;
  wire                    wait_pick_valid;
  wire [          IW-1:0] wait_pick_chain;
  wire                    yield_pick_any;
  wire [          IW-1:0] yield_pick_chain;
  wire                    tmo_any;
  wire [          IW-1:0] tmo_chain;
  wire                    tret_handshake = tret_valid_reg && rs_tret_ready;
  wire [          IW-1:0] free_chain = en_chain_reg[rs_free_entry*IW+:IW];
  wire [          IW-1:0] tret_chain = en_chain_reg[tret_entry_reg*IW+:IW];

  rfa_tracker_chain #(
      .NUM_ENTRY  (NUM_ENTRY),
      .ENTRY_W    (ENTRY_W),
      .WAY_STATE_W(WAY_STATE_W),
      .NUM_EVENT  (NUM_EVENT),
      .NUM_HOLD   (NUM_HOLD),
      .ASK_W      (ASK_W)
  ) u_chain (
      .clk               (clk),
      .rst_n             (rst_n),
      .lk_valid          (lk_valid),
      .lk_line           (lk_line),
      .ca_lk_hit         (ca_lk_hit),
      .ca_lk_set         (ca_lk_set),
      .ca_lk_way         (ca_lk_way),
      .ca_lk_state       (ca_lk_state),
      .lk_admit          (lk_admit),
      .chain_avail_one   (chain_avail_one),
      .chain_avail_two   (chain_avail_two),
      .alloc_valid       (alloc),
      .alloc_entry       (entry_pick_reg),
      .alloc_chain       (alloc_chain),
      .alloc_is_head     (alloc_is_head),
      .link_tail         (link_tail),
      .link_behind       (link_behind),
      .pick_valid        (pick_valid),
      .pick_chain        (pick_chain),
      .pick_is_tail      (pick_is_tail),
      .pick_set          (pick_set),
      .pick_way          (pick_way),
      .chain_issue_ok    (chain_issue_ok),
      .chain_ask         (chain_ask),
      .miss_pick_valid   (miss_pick_valid),
      .miss_pick_chain   (miss_pick_chain),
      .miss_other_valid  (miss_other_valid),
      .miss_other_chain  (miss_other_chain),
      .miss_last_valid   (miss_last_valid),
      .miss_last_chain   (miss_last_chain),
      .tr_miss_valid     (tr_miss_valid),
      .tr_miss_line      (tr_miss_line),
      .tr_miss_new       (tr_miss_new),
      .ca_set_usable     (ca_set_usable),
      .ca_miss_ack       (ca_miss_ack),
      .ca_miss_set       (ca_miss_set),
      .ca_miss_way       (ca_miss_way),
      .wait_pick_valid   (wait_pick_valid),
      .wait_pick_chain   (wait_pick_chain),
      .yield_pick_any    (yield_pick_any),
      .yield_pick_chain  (yield_pick_chain),
      .tr_press_valid    (tr_press_valid),
      .tr_press_set      (tr_press_set),
      .tr_press_way      (tr_press_way),
      .co_rdo_set        (co_rdo_set),
      .tr_rdo_wait       (tr_rdo_wait),
      .rs_free_valid     (rs_free_valid),
      .free_chain        (free_chain),
      .tret_handshake    (tret_handshake),
      .tret_chain        (tret_chain),
      .ca_ev_valid       (ca_ev_valid),
      .ca_ev_set         (ca_ev_set),
      .ca_ev_way         (ca_ev_way),
      .ca_ev_lost_yield  (ca_ev_lost_yield),
      .tr_chain_end_valid(tr_chain_end_valid),
      .tr_chain_end_set  (tr_chain_end_set),
      .tr_chain_end_way  (tr_chain_end_way),
      .ca_hold_valid     (ca_hold_valid),
      .ca_hold_set       (ca_hold_set),
      .ca_hold_way       (ca_hold_way),
      .co_hold_valid     (co_hold_valid),
      .co_hold_set       (co_hold_set),
      .co_hold_way       (co_hold_way),
      .tr_hold_done_valid(tr_hold_done_valid),
      .tr_hold_done_set  (tr_hold_done_set),
      .tr_hold_done_way  (tr_hold_done_way),
      .co_tmo_valid      (co_tmo_valid),
      .co_tmo_set        (co_tmo_set),
      .co_tmo_way        (co_tmo_way),
      .tmo_any           (tmo_any),
      .tmo_chain         (tmo_chain)
  );

  // ISSUE PICK
  wire [        IW-1:0] pick_successor;
  wire [  NUM_GRAN-1:0] pick_skip_read;
  wire [ RFA_OPC_W-1:0] pick_opc;
  wire [RFA_SIZE_W-1:0] pick_size;
  wire [  OFFSET_W-1:0] pick_offset;
  wire [ RFA_RID_W-1:0] pick_rid;
  wire [ RFA_SEQ_W-1:0] pick_seq;
  wire [RFA_POOL_W-1:0] pick_pool;

  rfa_tracker_pick #(
      .NUM_ENTRY(NUM_ENTRY),
      .ENTRY_W  (ENTRY_W),
      .NUM_GRAN (NUM_GRAN),
      .OFFSET_W (OFFSET_W),
      .ASK_W    (ASK_W)
  ) u_pick (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc),
      .alloc_entry     (entry_pick_reg),
      .en_valid_reg    (en_valid_reg),
      .en_head_reg     (en_head_reg),
      .en_tail_reg     (en_tail_reg),
      .en_chain_reg    (en_chain_reg),
      .en_next_reg     (en_next_reg),
      .en_opc_reg      (en_opc_reg),
      .en_size_reg     (en_size_reg),
      .en_offset_reg   (en_offset_reg),
      .en_rid_reg      (en_rid_reg),
      .en_seq_reg      (en_seq_reg),
      .en_pool_reg     (en_pool_reg),
      .chain_issue_ok  (chain_issue_ok),
      .chain_ask       (chain_ask),
      .ca_rd_ok        (ca_rd_ok),
      .ca_wr_ok_int    (ca_wr_ok_int),
      .ca_wr_ok_fp     (ca_wr_ok_fp),
      .ca_cmp_ok_int   (ca_cmp_ok_int),
      .ca_cmp_ok_fp    (ca_cmp_ok_fp),
      .pick_valid      (pick_valid),
      .pick_grant      (pick_grant),
      .pick_entry      (pick_entry),
      .pick_chain      (pick_chain),
      .pick_is_tail    (pick_is_tail),
      .pick_successor  (pick_successor),
      .pick_skip_read  (pick_skip_read),
      .pick_opc        (pick_opc),
      .pick_size       (pick_size),
      .pick_offset     (pick_offset),
      .pick_rid        (pick_rid),
      .pick_seq        (pick_seq),
      .pick_pool       (pick_pool),
      .miss_last_valid (miss_last_valid),
      .miss_last_chain (miss_last_chain),
      .miss_pick_valid (miss_pick_valid),
      .miss_pick_chain (miss_pick_chain),
      .miss_other_valid(miss_other_valid),
      .miss_other_chain(miss_other_chain),
      .wait_pick_valid (wait_pick_valid),
      .wait_pick_chain (wait_pick_chain),
      .yield_pick_any  (yield_pick_any),
      .yield_pick_chain(yield_pick_chain),
      .claim_valid_reg (tr_claim_valid),
      .claim_entry_reg (tr_claim_entry),
      .claim_mask_reg  (tr_claim_mask),
      .claim_fp_reg    (tr_claim_fp)
  );

  // TIMEOUT RETRY PICK
  wire                  tret_load = (!tret_valid_reg || rs_tret_ready) && (|en_tret_reg);
  wire [         N-1:0] tret_pick_onehot = en_tret_reg & (~en_tret_reg + {{(N - 1) {1'b0}}, 1'b1});
  wire [        IW-1:0] tret_pick = encode(tret_pick_onehot);
  reg  [ RFA_RID_W-1:0] tret_pick_rid;
  reg  [ RFA_SEQ_W-1:0] tret_pick_seq;
  reg  [RFA_POOL_W-1:0] tret_pick_pool;

  always @(*) begin : tret_fields
    integer e;
    tret_pick_rid  = {RFA_RID_W{1'b0}};
    tret_pick_seq  = {RFA_SEQ_W{1'b0}};
    tret_pick_pool = {RFA_POOL_W{1'b0}};
    for (e = 0; e < N; e = e + 1) begin
      tret_pick_rid = tret_pick_rid
          | ({RFA_RID_W{tret_pick_onehot[e]}} & en_rid_reg[e*RFA_RID_W+:RFA_RID_W]);
      tret_pick_seq = tret_pick_seq
          | ({RFA_SEQ_W{tret_pick_onehot[e]}} & en_seq_reg[e*RFA_SEQ_W+:RFA_SEQ_W]);
      tret_pick_pool = tret_pick_pool
          | ({RFA_POOL_W{tret_pick_onehot[e]}} & en_pool_reg[e*RFA_POOL_W+:RFA_POOL_W]);
    end
  end

  // ENTRY UPDATE
  reg [N-1:0] alloc_here;
  reg         removed;

  always @(*) begin : entry_update
    integer e;
    en_valid_next  = en_valid_reg;
    en_head_next   = en_head_reg;
    en_queued_next = en_queued_reg;
    en_tail_next   = en_tail_reg;
    en_tret_next   = en_tret_reg;
    en_chain_next  = en_chain_reg;
    en_next_next   = en_next_reg;

    for (e = 0; e < N; e = e + 1) begin
      alloc_here[e] = alloc && (entry_pick_reg == e[IW-1:0]);
      if (alloc_here[e]) begin
        en_valid_next[e] = 1'b1;
        en_chain_next[e*IW+:IW] = alloc_chain;
        en_queued_next[e] = 1'b1;
        en_head_next[e] = alloc_is_head;
      end
      if (pick_grant[e]) begin
        en_queued_next[e] = 1'b0;
        en_head_next[e]   = 1'b0;
      end
      if (pick_valid && !pick_is_tail && (pick_successor == e[IW-1:0])) begin
        en_head_next[e] = 1'b1;
      end
      removed = tmo_any && en_queued_next[e] && (en_chain_next[e*IW+:IW] == tmo_chain);
      if (removed) begin
        en_queued_next[e] = 1'b0;
        en_head_next[e]   = 1'b0;
        en_tret_next[e]   = 1'b1;
      end
      if (tret_load && tret_pick_onehot[e]) begin
        en_tret_next[e] = 1'b0;
      end
      if ((rs_free_valid && (rs_free_entry == e[IW-1:0]))
          || (tret_handshake && (tret_entry_reg == e[IW-1:0]))) begin
        en_valid_next[e] = 1'b0;
      end

      // The tail is written only while it is still queued, because an issued tail may
      // already be freed and reused by another chain.
      if (link_behind && (link_tail == e[IW-1:0])) begin
        en_next_next[e*IW+:IW] = entry_pick_reg;
        en_tail_next[e] = 1'b0;
      end
      if (alloc_here[e]) begin
        en_tail_next[e] = 1'b1;
      end
    end
  end

  // FREE ENTRY FOR THE NEXT ALLOCATION
  // An entry taken in I3 is marked at the edge that registers the next pick, so one pick
  // register is enough.
  wire [N-1:0] entry_avail = ~en_valid_next;
  wire [N-1:0] entry_low_onehot = entry_avail & (~entry_avail + {{(N - 1) {1'b0}}, 1'b1});
  wire entry_two = |(entry_avail & ~entry_low_onehot);
  wire entry_room = |entry_avail;

  // SEQUENTIAL STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      en_valid_reg <= {N{1'b0}};
      en_head_reg <= {N{1'b0}};
      en_queued_reg <= {N{1'b0}};
      en_tail_reg <= {N{1'b0}};
      en_tret_reg <= {N{1'b0}};
      en_chain_reg <= {N * IW{1'b0}};
      en_next_reg <= {N * IW{1'b0}};
      entry_pick_reg <= {IW{1'b0}};
      alloc_ok_reg <= 1'b1;  // every entry and chain slot is free after reset
      alloc_two_ok_reg <= 1'b1;
      is_valid_reg <= 1'b0;
      tret_valid_reg <= 1'b0;
    end else begin
      en_valid_reg <= en_valid_next;
      en_head_reg <= en_head_next;
      en_queued_reg <= en_queued_next;
      en_tail_reg <= en_tail_next;
      en_tret_reg <= en_tret_next;
      en_chain_reg <= en_chain_next;
      en_next_reg <= en_next_next;
      entry_pick_reg <= encode(entry_low_onehot);
      alloc_ok_reg <= entry_room && chain_avail_one;
      alloc_two_ok_reg <= entry_two && chain_avail_two;
      is_valid_reg <= pick_valid;
      if (tret_load) begin
        tret_valid_reg <= 1'b1;
      end else if (tret_handshake) begin
        tret_valid_reg <= 1'b0;
      end
    end
  end

  // PAYLOAD REGISTERS
  always @(posedge clk) begin : payload_registers
    integer e;
    for (e = 0; e < N; e = e + 1) begin
      if (alloc_here[e]) begin
        en_rid_reg[e*RFA_RID_W+:RFA_RID_W] <= al_rid;
        en_seq_reg[e*RFA_SEQ_W+:RFA_SEQ_W] <= al_seq;
        en_pool_reg[e*RFA_POOL_W+:RFA_POOL_W] <= al_pool;
        en_opc_reg[e*RFA_OPC_W+:RFA_OPC_W] <= al_opc;
        en_size_reg[e*RFA_SIZE_W+:RFA_SIZE_W] <= al_size;
        en_offset_reg[e*OFFSET_W+:OFFSET_W] <= al_addr[OFFSET_W-1:0];
      end
    end

    is_entry_reg <= pick_entry;
    is_set_reg <= pick_set;
    is_way_reg <= pick_way;
    is_skip_read_reg <= pick_skip_read;
    is_opc_reg <= pick_opc;
    is_size_reg <= pick_size;
    is_offset_reg <= pick_offset;
    is_rid_reg <= pick_rid;
    is_seq_reg <= pick_seq;
    is_pool_reg <= pick_pool;

    if (tret_load) begin
      tret_entry_reg <= tret_pick;
      tret_rid_reg   <= tret_pick_rid;
      tret_seq_reg   <= tret_pick_seq;
      tret_pool_reg  <= tret_pick_pool;
    end
  end

  // OPERAND RAM
  rfa_tracker_opnd #(
      .NUM_ENTRY(NUM_ENTRY),
      .ENTRY_W  (ENTRY_W)
  ) u_opnd (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (alloc),
      .wr_entry   (entry_pick_reg),
      .wr_opnd    (al_opnd),
      .rd_en      (is_valid_reg),
      .rd_entry   (is_entry_reg),
      .op_valid   (op_valid),
      .op_opnd    (op_opnd),
      .op_dbe     (op_dbe),
      .op_ce      (tr_ce),
      .op_ue      (tr_ue),
      .op_syndrome(tr_err_syndrome),
      .op_row     (tr_err_row)
  );

  // OUTPUTS
  assign tr_alloc_ok = alloc_ok_reg;
  assign tr_alloc_two_ok = alloc_two_ok_reg;

  assign is_valid = is_valid_reg;
  assign is_entry = is_entry_reg;
  assign is_set = is_set_reg;
  assign is_way = is_way_reg;
  assign is_bank = is_offset_reg[OFFSET_W-1:BANK_LSB];
  assign is_skip_read = is_skip_read_reg;
  assign is_opc = is_opc_reg;
  assign is_size = is_size_reg;
  assign is_offset = is_offset_reg;
  assign is_rid = is_rid_reg;
  assign is_seq = is_seq_reg;
  assign is_pool = is_pool_reg;

  assign tr_tret_valid = tret_valid_reg;
  assign tr_tret_entry = tret_entry_reg;
  assign tr_tret_rid = tret_rid_reg;
  assign tr_tret_seq = tret_seq_reg;
  assign tr_tret_pool = tret_pool_reg;

endmodule
