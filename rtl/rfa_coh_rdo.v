// Hold and read-out requests of the coherence agent.
`include "rfa_widths.vh"
module rfa_coh_rdo #(
    parameter integer NUM_MB = `RFA_NUM_MB,
    parameter integer MB_INDEX_W = (NUM_MB > 1) ? $clog2(NUM_MB) : 1,
    parameter integer NUM_SNP_SLOT = `RFA_NUM_SNP_SLOT,
    parameter integer SNP_SLOT_W = $clog2(NUM_SNP_SLOT),
    parameter integer WB_WAIT_LIMIT = 64  // snoop-first cycles before a writeback turn
) (
    input wire clk,
    input wire rst_n,

    // SET-PRESSURE YIELD
    input  wire                  yield_hold_pend,
    input  wire [`RFA_SET_W-1:0] yield_set,
    input  wire [`RFA_WAY_W-1:0] yield_way,
    output wire                  yield_hold_ack,

    // HOLDS TO THE TRACKER
    output wire                  co_hold_valid,
    output wire [`RFA_SET_W-1:0] co_hold_set,
    output wire [`RFA_WAY_W-1:0] co_hold_way,

    // SNOOP SLOTS
    input  wire [                        NUM_SNP_SLOT-1:0] snp_hold_req,
    input  wire [NUM_SNP_SLOT*(`RFA_SET_W+`RFA_WAY_W)-1:0] snp_hold_set_way,
    output wire [                        NUM_SNP_SLOT-1:0] snp_hold_ack,
    input  wire [                        NUM_SNP_SLOT-1:0] snp_rdo_req,
    output wire [                        NUM_SNP_SLOT-1:0] snp_rdo_ack,
    output wire [                        NUM_SNP_SLOT-1:0] snp_rdo_taken,

    // WRITEBACK SLOTS
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                        NUM_MB-1:0] wb_rdo_req,        // read by the checker only
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [NUM_MB*(`RFA_SET_W+`RFA_WAY_W)-1:0] wb_rdo_set_way,
    input  wire [                        NUM_MB-1:0] wb_rdo_lose,
    input  wire                                      wb_rdo_room,
    output wire [                        NUM_MB-1:0] wb_rdo_ack,
    output wire                                      wb_rdo_issued,
    input  wire                                      wb_rdo_start,
    input  wire [                    MB_INDEX_W-1:0] wb_rdo_start_slot,

    // VICTIM OF A NEW MISS BUFFER
    input  wire                  vic_alloc,
    input  wire [MB_INDEX_W-1:0] alloc_slot,
    input  wire [`RFA_SET_W-1:0] ca_mb_set,
    input  wire [`RFA_WAY_W-1:0] ca_mb_way,
    output wire                  rdo_load_alloc,

    // READ-OUTS
    output wire                  co_rdo_valid,
    output wire [`RFA_SET_W-1:0] co_rdo_set,
    output wire [`RFA_WAY_W-1:0] co_rdo_way,
    output wire [   `RFA_MB_W:0] co_rdo_dest,
    output wire                  co_rdo_lose,
    input  wire                  ca_rdo_ready
);

  `include "rfa_defs.vh"

  localparam integer SET_WAY_W = RFA_SET_W + RFA_WAY_W;
  localparam integer RDO_DEST_W = RFA_MB_W + 1;
  localparam integer RDO_SNOOP_BIT = RFA_MB_W;
  localparam [NUM_MB-1:0] MB_ONE = 1;
  localparam [NUM_SNP_SLOT-1:0] SNP_ONE = 1;

  function [SNP_SLOT_W-1:0] lowest_snp;
    input [NUM_SNP_SLOT-1:0] vector;
    integer k;
    begin
      lowest_snp = {SNP_SLOT_W{1'b0}};
      for (k = NUM_SNP_SLOT - 1; k >= 0; k = k - 1) begin
        if (vector[k]) lowest_snp = k[SNP_SLOT_W-1:0];
      end
    end
  endfunction

  // Round-robin pick, starting after the slot served last.
  function [SNP_SLOT_W-1:0] next_snp;
    input [NUM_SNP_SLOT-1:0] vector;
    input [SNP_SLOT_W-1:0] last;
    reg [NUM_SNP_SLOT-1:0] after;
    integer k;
    begin
      for (k = 0; k < NUM_SNP_SLOT; k = k + 1) begin
        after[k] = vector[k] && (k[SNP_SLOT_W-1:0] > last);
      end
      next_snp = (|after) ? lowest_snp(after) : lowest_snp(vector);
    end
  endfunction

  // HOLD REQUESTS
  // One hold per cycle goes to the tracker, the yield ahead of snoops. The slot's {set, way}
  // is taken through its one-hot acknowledge.
  reg hold_valid_reg;
  reg [RFA_SET_W-1:0] hold_set_reg;
  reg [RFA_WAY_W-1:0] hold_way_reg;
  wire hold_snp_any = |snp_hold_req;
  wire [SNP_SLOT_W-1:0] hold_snp_slot = lowest_snp(snp_hold_req);
  wire [NUM_SNP_SLOT-1:0] hold_snp_pick = hold_snp_any ? (SNP_ONE << hold_snp_slot) : {NUM_SNP_SLOT{1'b0}};
  reg [SET_WAY_W-1:0] hold_snp_set_way;

  assign yield_hold_ack = yield_hold_pend;
  assign snp_hold_ack   = yield_hold_pend ? {NUM_SNP_SLOT{1'b0}} : hold_snp_pick;

  always @(*) begin : p_hold_select
    integer s;
    hold_snp_set_way = {SET_WAY_W{1'b0}};
    for (s = 0; s < NUM_SNP_SLOT; s = s + 1) begin
      hold_snp_set_way = hold_snp_set_way
                       | (snp_hold_set_way[SET_WAY_W*s+:SET_WAY_W] & {SET_WAY_W{hold_snp_pick[s]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= yield_hold_pend || hold_snp_any;
    end
  end

  always @(posedge clk) begin
    if (yield_hold_pend) begin
      hold_set_reg <= yield_set;
      hold_way_reg <= yield_way;
    end else begin
      hold_set_reg <= hold_snp_set_way[RFA_WAY_W+:RFA_SET_W];
      hold_way_reg <= hold_snp_set_way[RFA_WAY_W-1:0];
    end
  end

  assign co_hold_valid = hold_valid_reg;
  assign co_hold_set   = hold_set_reg;
  assign co_hold_way   = hold_way_reg;

  // WRITEBACK READ-OUT ORDER
  // Writeback slots are read out in the order they asked, a victim from its allocation and a
  // yield from the end of its hold. Both can ask in one cycle, so the queue takes two entries
  // a cycle. A slot is queued at most once and leaves only from the head.
  localparam integer ORDER_COUNT_W = $clog2(NUM_MB + 1);
  localparam [ORDER_COUNT_W-1:0] ORDER_ONE = 1;

  reg [NUM_MB*MB_INDEX_W-1:0] order_reg;  // head in the low bits
  reg [NUM_MB*MB_INDEX_W-1:0] order_next;
  reg [ORDER_COUNT_W-1:0] order_count_reg;
  wire order_push_alloc = vic_alloc && !rdo_load_alloc;
  wire order_push_yield = wb_rdo_start;
  wire order_pop;
  wire order_wait = (order_count_reg != {ORDER_COUNT_W{1'b0}});
  wire [MB_INDEX_W-1:0] order_head = order_reg[MB_INDEX_W-1:0];
  wire [ORDER_COUNT_W-1:0] order_base = order_count_reg - (order_pop ? ORDER_ONE : {ORDER_COUNT_W{1'b0}});
  wire [ORDER_COUNT_W-1:0] order_yield_at = order_base + (order_push_alloc ? ORDER_ONE : {ORDER_COUNT_W{1'b0}});
  wire [NUM_MB*MB_INDEX_W-1:0] order_shifted = order_pop ? (order_reg >> MB_INDEX_W) : order_reg;

  always @(*) begin : p_order_next
    integer e;
    for (e = 0; e < NUM_MB; e = e + 1) begin
      if (order_push_alloc && (order_base == e[ORDER_COUNT_W-1:0])) begin
        order_next[MB_INDEX_W*e+:MB_INDEX_W] = alloc_slot;
      end else if (order_push_yield && (order_yield_at == e[ORDER_COUNT_W-1:0])) begin
        order_next[MB_INDEX_W*e+:MB_INDEX_W] = wb_rdo_start_slot;
      end else begin
        order_next[MB_INDEX_W*e+:MB_INDEX_W] = order_shifted[MB_INDEX_W*e+:MB_INDEX_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      order_count_reg <= {ORDER_COUNT_W{1'b0}};
      order_reg       <= {(NUM_MB * MB_INDEX_W) {1'b0}};
    end else begin
      order_count_reg <= order_yield_at + (order_push_yield ? ORDER_ONE : {ORDER_COUNT_W{1'b0}});
      order_reg       <= order_next;
    end
  end

  // READ-OUT REQUESTS
  // Snoop read-outs go first, round-robin among the slots, so a stream of snoops through one
  // slot cannot starve the read-out of another. Once writeback slots have waited
  // WB_WAIT_LIMIT cycles without a load, no snoop read-out is loaded until the head slot is,
  // so a stream of snoops cannot starve them either. The wait is not counted while a
  // writeback read-out holds the register, so that a snoop read-out goes between two such
  // loads however long the cache takes. A new request is loaded only into an empty register.
  localparam integer WB_WAIT_W = $clog2(WB_WAIT_LIMIT + 1);
  localparam [WB_WAIT_W-1:0] WB_WAIT_DUE = WB_WAIT_LIMIT[WB_WAIT_W-1:0];

  reg rdo_valid_reg;
  reg [RFA_SET_W-1:0] rdo_set_reg;
  reg [RFA_WAY_W-1:0] rdo_way_reg;
  reg [RDO_DEST_W-1:0] rdo_dest_reg;
  reg rdo_lose_reg;
  reg [WB_WAIT_W-1:0] rdo_wb_wait_reg;

  reg [SNP_SLOT_W-1:0] rdo_snp_last_reg;
  wire rdo_snp_any = |snp_rdo_req;
  wire [SNP_SLOT_W-1:0] rdo_snp_slot = next_snp(snp_rdo_req, rdo_snp_last_reg);
  wire [    NUM_SNP_SLOT-1:0] rdo_snp_pick = rdo_snp_any ? (SNP_ONE << rdo_snp_slot) : {NUM_SNP_SLOT{1'b0}};
  wire rdo_wb_due = (rdo_wb_wait_reg == WB_WAIT_DUE);
  wire rdo_snp_go = rdo_snp_any && !rdo_wb_due;
  wire rdo_wb_any = order_wait && wb_rdo_room;
  wire [MB_INDEX_W-1:0] rdo_wb_slot = order_head;
  wire [NUM_MB-1:0] rdo_wb_pick = order_wait ? (MB_ONE << rdo_wb_slot) : {NUM_MB{1'b0}};
  wire rdo_load_snp = !rdo_valid_reg && rdo_snp_go;
  wire rdo_load_wb = !rdo_valid_reg && !rdo_snp_go && rdo_wb_any;
  wire rdo_issued = rdo_valid_reg && ca_rdo_ready;
  reg [SET_WAY_W-1:0] rdo_snp_set_way;
  reg [SET_WAY_W-1:0] rdo_wb_set_way;
  reg rdo_wb_lose;

  assign order_pop = rdo_load_wb;
  assign rdo_load_alloc = !rdo_valid_reg && !rdo_snp_any && !order_wait && vic_alloc && wb_rdo_room;
  assign wb_rdo_issued = rdo_issued && !rdo_dest_reg[RDO_SNOOP_BIT];

  always @(posedge clk) begin
    if (!rst_n || !order_wait || rdo_load_wb) begin
      rdo_wb_wait_reg <= {WB_WAIT_W{1'b0}};
    end else if (!rdo_wb_due && !(rdo_valid_reg && !rdo_dest_reg[RDO_SNOOP_BIT])) begin
      rdo_wb_wait_reg <= rdo_wb_wait_reg + 1'b1;
    end
  end

  always @(*) begin : p_rdo_select
    integer s;
    integer i;
    rdo_snp_set_way = {SET_WAY_W{1'b0}};
    for (s = 0; s < NUM_SNP_SLOT; s = s + 1) begin
      rdo_snp_set_way = rdo_snp_set_way
                      | (snp_hold_set_way[SET_WAY_W*s+:SET_WAY_W] & {SET_WAY_W{rdo_snp_pick[s]}});
    end
    rdo_wb_set_way = {SET_WAY_W{1'b0}};
    rdo_wb_lose    = 1'b0;
    for (i = 0; i < NUM_MB; i = i + 1) begin
      rdo_wb_set_way = rdo_wb_set_way
                     | (wb_rdo_set_way[SET_WAY_W*i+:SET_WAY_W] & {SET_WAY_W{rdo_wb_pick[i]}});
      rdo_wb_lose = rdo_wb_lose | (wb_rdo_lose[i] & rdo_wb_pick[i]);
    end
  end

  assign snp_rdo_ack = rdo_load_snp ? rdo_snp_pick : {NUM_SNP_SLOT{1'b0}};
  assign wb_rdo_ack  = rdo_load_wb ? rdo_wb_pick : {NUM_MB{1'b0}};

  // The snoop slot learns when the cache takes its read-out, so that it accepts the line
  // only after that.
  wire [SNP_SLOT_W-1:0] rdo_dest_slot = rdo_dest_reg[SNP_SLOT_W-1:0];
  assign snp_rdo_taken = (rdo_issued && rdo_dest_reg[RDO_SNOOP_BIT]) ? (SNP_ONE << rdo_dest_slot)
                                                                      : {NUM_SNP_SLOT{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      rdo_snp_last_reg <= {SNP_SLOT_W{1'b0}};
    end else if (rdo_load_snp) begin
      rdo_snp_last_reg <= rdo_snp_slot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdo_valid_reg <= 1'b0;
    end else if (rdo_load_snp || rdo_load_wb || rdo_load_alloc) begin
      rdo_valid_reg <= 1'b1;
    end else if (rdo_issued) begin
      rdo_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rdo_load_snp) begin
      rdo_set_reg  <= rdo_snp_set_way[RFA_WAY_W+:RFA_SET_W];
      rdo_way_reg  <= rdo_snp_set_way[RFA_WAY_W-1:0];
      rdo_dest_reg <= {1'b1, {(RFA_MB_W - SNP_SLOT_W) {1'b0}}, rdo_snp_slot};
      rdo_lose_reg <= 1'b1;
    end else if (rdo_load_wb) begin
      rdo_set_reg  <= rdo_wb_set_way[RFA_WAY_W+:RFA_SET_W];
      rdo_way_reg  <= rdo_wb_set_way[RFA_WAY_W-1:0];
      rdo_dest_reg <= {1'b0, {(RFA_MB_W - MB_INDEX_W) {1'b0}}, rdo_wb_slot};
      rdo_lose_reg <= rdo_wb_lose;
    end else if (rdo_load_alloc) begin
      rdo_set_reg  <= ca_mb_set;
      rdo_way_reg  <= ca_mb_way;
      rdo_dest_reg <= {1'b0, {(RFA_MB_W - MB_INDEX_W) {1'b0}}, alloc_slot};
      rdo_lose_reg <= 1'b0;
    end
  end

  assign co_rdo_valid = rdo_valid_reg;
  assign co_rdo_set   = rdo_set_reg;
  assign co_rdo_way   = rdo_way_reg;
  assign co_rdo_dest  = rdo_dest_reg;
  assign co_rdo_lose  = rdo_lose_reg;

endmodule
