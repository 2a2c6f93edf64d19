// Completion queue, pool capture and the response link.
`include "rfa_widths.vh"
module rfa_resp #(
    parameter integer RSP_CREDITS = `RFA_RSP_CREDITS,
    parameter integer SYNC_IDLE_W = `RFA_SYNC_IDLE_W,
    parameter integer NUM_ENTRY   = `RFA_NUM_TRK,          // tracker entries
    parameter integer CQ_FREE_W   = $clog2(NUM_ENTRY + 1)  // derived, leave at default
) (
    input wire clk,
    input wire rst_n,

    // COMPLETIONS FROM THE CACHE
    input  wire                     cp_valid,
    input  wire [   `RFA_TRK_W-1:0] cp_entry,
    input  wire [   `RFA_RID_W-1:0] cp_rid,
    input  wire [   `RFA_SEQ_W-1:0] cp_seq,
    input  wire [  `RFA_POOL_W-1:0] cp_pool,
    input  wire [`RFA_STATUS_W-1:0] cp_status,
    input  wire [ `RFA_VALUE_W-1:0] cp_value,
    output reg  [    CQ_FREE_W-1:0] rs_cq_free,

    // BARRIER COMPLETIONS
    input  wire                     sy_cp_valid,
    input  wire [   `RFA_RID_W-1:0] sy_cp_rid,
    input  wire [   `RFA_SEQ_W-1:0] sy_cp_seq,
    input  wire [  `RFA_POOL_W-1:0] sy_cp_pool,
    input  wire [`RFA_STATUS_W-1:0] sy_cp_status,
    input  wire [ `RFA_VALUE_W-1:0] sy_cp_value,
    output wire                     rs_sy_cp_ready,

    // TIMEOUT RETRIES FROM THE TRACKER
    input  wire                   tr_tret_valid,
    input  wire [ `RFA_TRK_W-1:0] tr_tret_entry,
    input  wire [ `RFA_RID_W-1:0] tr_tret_rid,
    input  wire [ `RFA_SEQ_W-1:0] tr_tret_seq,
    input  wire [`RFA_POOL_W-1:0] tr_tret_pool,
    output wire                   rs_tret_ready,

    // REPLAYS
    input  wire                     dd_rpl_valid,
    input  wire [   `RFA_RID_W-1:0] dd_rpl_rid,
    input  wire [   `RFA_SEQ_W-1:0] dd_rpl_seq,
    input  wire [`RFA_STATUS_W-1:0] dd_rpl_status,
    input  wire [ `RFA_VALUE_W-1:0] dd_rpl_value,
    output wire                     rs_rpl_ready,

    // IMMEDIATE RESPONSES
    input  wire                     ig_imm_valid,
    input  wire [   `RFA_RID_W-1:0] ig_imm_rid,
    input  wire [   `RFA_SEQ_W-1:0] ig_imm_seq,
    input  wire [`RFA_STATUS_W-1:0] ig_imm_status,
    output wire                     rs_imm_ready,

    // POOL CAPTURE AND CANCEL
    output wire                     rs_cap_valid,
    output wire [   `RFA_RID_W-1:0] rs_cap_rid,
    output wire [   `RFA_SEQ_W-1:0] rs_cap_seq,
    output wire [  `RFA_POOL_W-1:0] rs_cap_pool,
    output wire [`RFA_STATUS_W-1:0] rs_cap_status,
    output wire [ `RFA_VALUE_W-1:0] rs_cap_value,
    input  wire                     dd_cap_ready,
    output reg                      rs_cancel_valid,
    output reg  [   `RFA_RID_W-1:0] rs_cancel_rid,
    output reg  [   `RFA_SEQ_W-1:0] rs_cancel_seq,
    output reg  [  `RFA_POOL_W-1:0] rs_cancel_pool,

    // TRACKER ENTRY RELEASE
    output reg                  rs_free_valid,
    output reg [`RFA_TRK_W-1:0] rs_free_entry,

    // CONFIGURATION AND COUNTS
    input  wire [SYNC_IDLE_W-1:0] cfg_sync_idle,
    output reg                    rs_retry_sent,  // RETRY flit sent
    output reg                    rs_cap_count,   // executed outcome captured

    // RESPONSE LINK
    output wire                      m_rsp_valid,
    output wire [    `RFA_RSP_W-1:0] m_rsp_flit,
    output wire [`RFA_RSP_PAR_W-1:0] m_rsp_par,
    input  wire                      m_rsp_credit
);

  `include "rfa_defs.vh"

  localparam integer BAR_SLOTS = 4;
  localparam integer CQ_DEPTH = NUM_ENTRY + BAR_SLOTS;
  localparam integer CQ_PTR_W = $clog2(CQ_DEPTH);
  localparam integer CQ_CNT_W = CQ_FREE_W;
  localparam integer BAR_CNT_W = $clog2(BAR_SLOTS + 1);
  localparam integer SIDE_DEPTH = 2;  // timeout retry and immediate queues
  localparam integer SIDE_CNT_W = $clog2(SIDE_DEPTH + 1);
  localparam integer CQ_W = 1 + RFA_TRK_W + RFA_RID_W + RFA_SEQ_W + RFA_POOL_W + RFA_STATUS_W
                          + RFA_VALUE_W;
  localparam integer TRET_W = RFA_RID_W + RFA_SEQ_W + RFA_POOL_W;
  localparam integer IMM_W = RFA_RID_W + RFA_SEQ_W + RFA_STATUS_W;
  localparam [CQ_PTR_W-1:0] CQ_LAST = CQ_DEPTH[CQ_PTR_W-1:0] - 1'b1;
  localparam [CQ_CNT_W-1:0] CQ_ONE = {{(CQ_CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CQ_CNT_W-1:0] TRK_ALL = NUM_ENTRY[CQ_CNT_W-1:0];
  localparam [BAR_CNT_W-1:0] BAR_LIMIT = BAR_SLOTS[BAR_CNT_W-1:0];
  localparam [BAR_CNT_W-1:0] BAR_ONE = {{(BAR_CNT_W - 1) {1'b0}}, 1'b1};

  // CQ entry fields, from the top: barrier flag, entry, rid, seq, pool, status, value.
  localparam integer F_VALUE = 0;
  localparam integer F_STATUS = F_VALUE + RFA_VALUE_W;
  localparam integer F_POOL = F_STATUS + RFA_STATUS_W;
  localparam integer F_SEQ = F_POOL + RFA_POOL_W;
  localparam integer F_RID = F_SEQ + RFA_SEQ_W;
  localparam integer F_ENTRY = F_RID + RFA_RID_W;
  localparam integer F_BAR = F_ENTRY + RFA_TRK_W;

  function [CQ_PTR_W-1:0] ptr_step;
    input [CQ_PTR_W-1:0] ptr;
    begin
      ptr_step = (ptr == CQ_LAST) ? {CQ_PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // BARRIER COMPLETION HOLD
  reg sy_hold_valid_reg;
  reg [CQ_W-1:0] sy_hold_reg;
  reg [BAR_CNT_W-1:0] bar_count_reg;
  wire sy_insert = sy_hold_valid_reg && !cp_valid && (bar_count_reg < BAR_LIMIT);

  assign rs_sy_cp_ready = !sy_hold_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sy_hold_valid_reg <= 1'b0;
    end else begin
      sy_hold_valid_reg <= (sy_hold_valid_reg && !sy_insert) || sy_cp_valid && rs_sy_cp_ready;
    end
  end

  always @(posedge clk) begin
    if (sy_cp_valid && rs_sy_cp_ready) begin
      sy_hold_reg <= {
        1'b1, {RFA_TRK_W{1'b0}}, sy_cp_rid, sy_cp_seq, sy_cp_pool, sy_cp_status, sy_cp_value
      };
    end
  end

  // COMPLETION QUEUE
  // One circular buffer with three pointers: write, capture and send. Entries between the
  // capture and write pointers wait for capture, those between send and capture for m_rsp.
  reg [CQ_W-1:0] cq_mem[0:CQ_DEPTH-1];
  reg [CQ_PTR_W-1:0] wr_ptr_reg;
  reg [CQ_PTR_W-1:0] cap_ptr_reg;
  reg [CQ_PTR_W-1:0] snd_ptr_reg;
  reg [CQ_CNT_W-1:0] uncap_count_reg;
  reg [CQ_CNT_W-1:0] capd_count_reg;
  reg [CQ_CNT_W-1:0] atom_count_reg;

  wire cq_write = cp_valid || sy_insert;
  wire [CQ_W-1:0] cq_wdata = cp_valid ? {1'b0, cp_entry, cp_rid, cp_seq, cp_pool, cp_status,
                                         cp_value}
                                      : sy_hold_reg;

  always @(posedge clk) begin
    if (cq_write) begin
      cq_mem[wr_ptr_reg] <= cq_wdata;
    end
  end

  // CAPTURE
  wire [CQ_W-1:0] cap_entry = cq_mem[cap_ptr_reg];
  wire cap_fire = rs_cap_valid && dd_cap_ready;

  assign rs_cap_valid  = (uncap_count_reg != {CQ_CNT_W{1'b0}});
  assign rs_cap_rid    = cap_entry[F_RID+:RFA_RID_W];
  assign rs_cap_seq    = cap_entry[F_SEQ+:RFA_SEQ_W];
  assign rs_cap_pool   = cap_entry[F_POOL+:RFA_POOL_W];
  assign rs_cap_status = cap_entry[F_STATUS+:RFA_STATUS_W];
  assign rs_cap_value  = cap_entry[F_VALUE+:RFA_VALUE_W];

  // SEND CANDIDATE
  // The entry at the send pointer may leave in the cycle it is captured, because the pool
  // write lands at the same edge that registers the flit.
  wire [CQ_W-1:0] snd_entry = cq_mem[snd_ptr_reg];
  wire cq_ready = (capd_count_reg != {CQ_CNT_W{1'b0}}) || cap_fire;
  wire cq_empty = (capd_count_reg == {CQ_CNT_W{1'b0}}) && !rs_cap_valid;

  // TIMEOUT RETRY QUEUE
  // Each entry is cancelled in dedupe first and answered RETRY afterwards, so a resend never
  // meets the old IN_FLIGHT slot.
  wire [TRET_W-1:0] tret_head;
  wire tret_full;
  wire tret_empty;
  wire [SIDE_CNT_W-1:0] tret_count;
  reg tret_cancelled_reg;
  wire tret_grant;

  rfa_fifo #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(TRET_W)
  ) u_tret_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tr_tret_valid && rs_tret_ready),
      .push_data({tr_tret_rid, tr_tret_seq, tr_tret_pool}),
      .pop      (tret_grant),
      .head     (tret_head),
      .full     (tret_full),
      .empty    (tret_empty),
      .count    (tret_count)
  );

  assign rs_tret_ready = !tret_full;

  wire [RFA_RID_W-1:0] tret_rid = tret_head[RFA_POOL_W+RFA_SEQ_W+:RFA_RID_W];
  wire [RFA_SEQ_W-1:0] tret_seq = tret_head[RFA_POOL_W+:RFA_SEQ_W];
  wire [RFA_POOL_W-1:0] tret_pool = tret_head[RFA_POOL_W-1:0];

  // The tracker frees a timed-out entry itself when it hands it over, so only captures
  // use the free port.
  wire cap_frees = cap_fire && !cap_entry[F_BAR];
  wire tret_cancel = !tret_empty && !tret_cancelled_reg;
  wire tret_ready = !tret_empty && tret_cancelled_reg;

  // IMMEDIATE RESPONSE QUEUE
  wire [IMM_W-1:0] imm_head;
  wire imm_full;
  wire imm_empty;
  wire [SIDE_CNT_W-1:0] imm_count;
  wire imm_grant;

  rfa_fifo #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(IMM_W)
  ) u_imm_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ig_imm_valid && rs_imm_ready),
      .push_data({ig_imm_rid, ig_imm_seq, ig_imm_status}),
      .pop      (imm_grant),
      .head     (imm_head),
      .full     (imm_full),
      .empty    (imm_empty),
      .count    (imm_count)
  );

  assign rs_imm_ready = !imm_full;

  // ARBITRATION
  // Completions, then timeout retries, then replays, then immediate responses, then SYNC.
  // An immediate response that has waited IMM_WAIT cycles goes first. A stream that completes
  // in every cycle would otherwise hold back a RETRY for as long as it runs.
  // The credited send after a forced one takes the normal order, so a waiting completion
  // goes next. The wait counts cycles, and credits that come back more than IMM_WAIT cycles
  // apart would otherwise all go to aged immediate responses.
  localparam integer IMM_WAIT = 32;
  localparam integer IMM_WAIT_W = $clog2(IMM_WAIT + 1);
  wire has_credit;
  reg [IMM_WAIT_W-1:0] imm_wait_reg;
  reg cq_turn_reg;  // a forced immediate response went last
  wire imm_first = !imm_empty && (imm_wait_reg == IMM_WAIT[IMM_WAIT_W-1:0]) && !cq_turn_reg;
  // The other sends wait for an empty queue, not for a ready one. A replay read holds back a
  // capture, and a replay sent then would make room for the next read, so a stream of copies
  // of completed requests could keep a completion from capture for as long as it lasts.
  wire cq_grant = has_credit && cq_ready && !imm_first;
  assign tret_grant   = has_credit && cq_empty && !imm_first && tret_ready;
  assign rs_rpl_ready = has_credit && cq_empty && !imm_first && !tret_ready;
  wire rpl_grant = rs_rpl_ready && dd_rpl_valid;
  assign imm_grant = has_credit && !imm_empty
      && (imm_first || (cq_empty && !tret_ready && !dd_rpl_valid));
  wire credited_send = cq_grant || tret_grant || rpl_grant || imm_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      imm_wait_reg <= {IMM_WAIT_W{1'b0}};
    end else if (imm_empty || imm_grant) begin
      imm_wait_reg <= {IMM_WAIT_W{1'b0}};
    end else if (imm_wait_reg != IMM_WAIT[IMM_WAIT_W-1:0]) begin
      imm_wait_reg <= imm_wait_reg + {{(IMM_WAIT_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cq_turn_reg <= 1'b0;
    end else if (credited_send) begin
      cq_turn_reg <= imm_grant && imm_first;
    end
  end

  reg [RFA_RSP_W-1:0] send_flit;
  always @(*) begin
    if (cq_grant) begin
      send_flit = {
        snd_entry[F_VALUE+:RFA_VALUE_W],
        snd_entry[F_STATUS+:RFA_STATUS_W],
        snd_entry[F_SEQ+:RFA_SEQ_W],
        snd_entry[F_RID+:RFA_RID_W]
      };
    end else if (tret_grant) begin
      send_flit = {{RFA_VALUE_W{1'b0}}, RFA_ST_RETRY, tret_seq, tret_rid};
    end else if (rpl_grant) begin
      send_flit = {dd_rpl_value, dd_rpl_status, dd_rpl_seq, dd_rpl_rid};
    end else begin
      send_flit = {
        {RFA_VALUE_W{1'b0}},
        imm_head[RFA_STATUS_W-1:0],
        imm_head[RFA_STATUS_W+:RFA_SEQ_W],
        imm_head[IMM_W-1-:RFA_RID_W]
      };
    end
  end

  // RESPONSE LINK
  wire [RFA_SEQ_W-1:0] sync_count;
  wire [RFA_RSP_W-1:0] sync_flit = {
    {RFA_VALUE_W{1'b0}}, RFA_ST_SYNC, sync_count, {RFA_RID_W{1'b0}}
  };

  rfa_link_tx #(
      .FLIT_W (RFA_RSP_W),
      .CREDITS(RSP_CREDITS),
      .IDLE_W (SYNC_IDLE_W),
      .COUNT_W(RFA_SEQ_W)
  ) u_link (
      .clk          (clk),
      .rst_n        (rst_n),
      .has_credit   (has_credit),
      .send         (credited_send),
      .send_flit    (send_flit),
      .cfg_sync_idle(cfg_sync_idle),
      .sync_count   (sync_count),
      .sync_flit    (sync_flit),
      .m_valid      (m_rsp_valid),
      .m_flit       (m_rsp_flit),
      .m_par        (m_rsp_par),
      .m_credit     (m_rsp_credit)
  );

  // QUEUE POINTERS AND COUNTS
  wire snd_is_bar = snd_entry[F_BAR];
  wire [CQ_CNT_W-1:0] atom_count_next = atom_count_reg + (cp_valid ? CQ_ONE : {CQ_CNT_W{1'b0}})
                                      - ((cq_grant && !snd_is_bar) ? CQ_ONE : {CQ_CNT_W{1'b0}});


  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg      <= {CQ_PTR_W{1'b0}};
      cap_ptr_reg     <= {CQ_PTR_W{1'b0}};
      snd_ptr_reg     <= {CQ_PTR_W{1'b0}};
      uncap_count_reg <= {CQ_CNT_W{1'b0}};
      capd_count_reg  <= {CQ_CNT_W{1'b0}};
      atom_count_reg  <= {CQ_CNT_W{1'b0}};
      bar_count_reg   <= {BAR_CNT_W{1'b0}};
      rs_cq_free      <= TRK_ALL;
    end else begin
      if (cq_write) begin
        wr_ptr_reg <= ptr_step(wr_ptr_reg);
      end
      if (cap_fire) begin
        cap_ptr_reg <= ptr_step(cap_ptr_reg);
      end
      if (cq_grant) begin
        snd_ptr_reg <= ptr_step(snd_ptr_reg);
      end
      uncap_count_reg <= uncap_count_reg + (cq_write ? CQ_ONE : {CQ_CNT_W{1'b0}})
                                         - (cap_fire ? CQ_ONE : {CQ_CNT_W{1'b0}});
      capd_count_reg <= capd_count_reg + (cap_fire ? CQ_ONE : {CQ_CNT_W{1'b0}})
                                       - (cq_grant ? CQ_ONE : {CQ_CNT_W{1'b0}});
      atom_count_reg <= atom_count_next;
      bar_count_reg <= bar_count_reg + (sy_insert ? BAR_ONE : {BAR_CNT_W{1'b0}})
                                     - ((cq_grant && snd_is_bar) ? BAR_ONE : {BAR_CNT_W{1'b0}});
      rs_cq_free <= TRK_ALL - atom_count_next;
    end
  end

  // CANCEL AND RELEASE
  always @(posedge clk) begin
    if (!rst_n) begin
      tret_cancelled_reg <= 1'b0;
      rs_cancel_valid    <= 1'b0;
      rs_free_valid      <= 1'b0;
      rs_retry_sent      <= 1'b0;
      rs_cap_count       <= 1'b0;
    end else begin
      tret_cancelled_reg <= (tret_cancelled_reg && !tret_grant) || tret_cancel;
      rs_cancel_valid <= tret_cancel;
      rs_free_valid <= cap_frees;
      rs_retry_sent <= tret_grant || (imm_grant && (imm_head[RFA_STATUS_W-1:0] == RFA_ST_RETRY));
      rs_cap_count <= cap_fire;
    end
  end

  always @(posedge clk) begin
    if (tret_cancel) begin
      rs_cancel_rid  <= tret_rid;
      rs_cancel_seq  <= tret_seq;
      rs_cancel_pool <= tret_pool;
    end
    rs_free_entry <= cap_entry[F_ENTRY+:RFA_TRK_W];
  end

  // Queue fill levels are checked by the bound assertions only.
  wire unused_ok = &{1'b0, tret_count, imm_count, tr_tret_entry};

endmodule
