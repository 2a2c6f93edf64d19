// Replay queue, pool read-out and replay output of rfa_dedupe.
`include "rfa_widths.vh"
module rfa_dedupe_replay #(
    parameter integer RID_W        = $clog2(`RFA_NUM_RID),
    parameter integer POOL_W       = $clog2(`RFA_NUM_POOL),
    parameter integer REPLAY_DEPTH = `RFA_REPLAY_DEPTH,
    parameter integer RPL_FREE_W   = $clog2(REPLAY_DEPTH + 1)  // derived, leave at default
) (
    input wire clk,
    input wire rst_n,

    // REPLAY COMMIT (I3)
    input wire                  dq_commit_replay,
    input wire [     RID_W-1:0] dq_commit_rid,
    input wire [`RFA_SEQ_W-1:0] dq_commit_seq,
    input wire [    POOL_W-1:0] commit_entry,      // entry held since I1

    // POOL PORT
    output wire                                          replay_read,
    output wire [                            POOL_W-1:0] read_entry,
    input  wire [`RFA_POOL_DATA_W+`RFA_POOL_CHECK_W-1:0] pool_rdata0,
    input  wire [`RFA_POOL_DATA_W+`RFA_POOL_CHECK_W-1:0] pool_rdata1,

    // REPLAY TO RESP
    output reg  [   RPL_FREE_W-1:0] dd_rpl_free,
    output wire                     dd_rpl_valid,
    output wire [        RID_W-1:0] dd_rpl_rid,
    output wire [   `RFA_SEQ_W-1:0] dd_rpl_seq,
    output wire [`RFA_STATUS_W-1:0] dd_rpl_status,
    output wire [ `RFA_VALUE_W-1:0] dd_rpl_value,
    input  wire                     rs_rpl_ready,

    // ERROR REPORTS
    output reg [                  1:0] dd_ce,
    output reg [                  1:0] dd_ue,
    output reg [`RFA_POOL_CHECK_W-1:0] dd_syndrome0,
    output reg [`RFA_POOL_CHECK_W-1:0] dd_syndrome1,
    output reg [           POOL_W-1:0] dd_err_row
);

  `include "rfa_defs.vh"

  localparam integer SEQ_W = RFA_SEQ_W;
  localparam integer POOL_WORD_W = RFA_POOL_DATA_W + RFA_POOL_CHECK_W;
  localparam integer REPLAY_REQ_W = RID_W + SEQ_W;
  localparam integer REPLAY_QUEUE_W = REPLAY_REQ_W + POOL_W;
  localparam integer REPLAY_OUT_W = RID_W + SEQ_W + RFA_STATUS_W + RFA_VALUE_W;
  localparam integer REPLAY_OUT_DEPTH = 4;
  localparam integer OUT_COUNT_W = $clog2(REPLAY_OUT_DEPTH + 1);
  localparam [RPL_FREE_W-1:0] RPL_ALL = REPLAY_DEPTH[RPL_FREE_W-1:0];
  localparam [RPL_FREE_W-1:0] RPL_ONE = {{(RPL_FREE_W - 1) {1'b0}}, 1'b1};
  localparam [OUT_COUNT_W:0] OUT_LIMIT = REPLAY_OUT_DEPTH[OUT_COUNT_W:0];

  // REPLAY REQUESTS
  wire [REPLAY_QUEUE_W-1:0] replay_queue_head;
  wire [REPLAY_REQ_W-1:0] replay_head = replay_queue_head[REPLAY_QUEUE_W-1:POOL_W];
  wire replay_full;
  wire replay_empty;
  wire [RPL_FREE_W-1:0] replay_count;
  wire replay_issue;

  rfa_fifo #(
      .DEPTH(REPLAY_DEPTH),
      .WIDTH(REPLAY_QUEUE_W)
  ) u_replay_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dq_commit_replay),
      .push_data({dq_commit_rid, dq_commit_seq, commit_entry}),
      .pop      (replay_issue),
      .head     (replay_queue_head),
      .full     (replay_full),
      .empty    (replay_empty),
      .count    (replay_count)
  );

  // Free entries are registered, so ingress can reserve them for the flits in I1 and I2.
  always @(posedge clk) begin
    if (!rst_n) begin
      dd_rpl_free <= RPL_ALL;
    end else if (dq_commit_replay && !replay_issue) begin
      dd_rpl_free <= dd_rpl_free - RPL_ONE;
    end else if (replay_issue && !dq_commit_replay) begin
      dd_rpl_free <= dd_rpl_free + RPL_ONE;
    end
  end

  // REPLAY READ (R0)
  // Every queued replay is sent. Its entry was held from I1, so it still holds the row of
  // the replayed sequence even when the window has moved past it.
  reg r1_valid_reg;
  reg r2_valid_reg;
  reg [REPLAY_REQ_W-1:0] r1_req_reg;
  reg [REPLAY_REQ_W-1:0] r2_req_reg;
  reg [POOL_W-1:0] r1_row_reg;
  reg [POOL_W-1:0] r2_row_reg;
  wire [OUT_COUNT_W-1:0] out_count;

  assign read_entry = replay_queue_head[POOL_W-1:0];
  assign replay_issue = !replay_empty
                     && ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, r1_valid_reg}
                         + {{OUT_COUNT_W{1'b0}}, r2_valid_reg} < OUT_LIMIT);
  assign replay_read = replay_issue;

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
    r1_row_reg <= read_entry;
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
      dd_ce <= {2{1'b0}};
      dd_ue <= {2{1'b0}};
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
  assign dd_rpl_rid    = out_head[REPLAY_OUT_W-1-:RID_W];
  assign dd_rpl_seq    = out_head[RFA_POOL_DATA_W+:SEQ_W];
  assign dd_rpl_status = out_head[RFA_VALUE_W+:RFA_STATUS_W];
  assign dd_rpl_value  = out_head[RFA_VALUE_W-1:0];

  // Counts and full flags are checked by the bound assertions only.
  wire unused_ok = &{1'b0, replay_count, replay_full, out_full};

endmodule
