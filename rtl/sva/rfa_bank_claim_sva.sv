// Issue progress of the oldest ready head while the banks hold it back.
`include "rfa_widths.vh"
module rfa_bank_claim_sva #(
    parameter integer BLOCKED_BOUND = 18,
    parameter integer NUM_ENTRY = `RFA_NUM_TRK,
    parameter integer ENTRY_W = $clog2(NUM_ENTRY)
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           tr_claim_valid,
    input wire [         `RFA_TRK_W-1:0] tr_claim_entry,
    input wire [          NUM_ENTRY-1:0] en_valid,
    input wire [          NUM_ENTRY-1:0] en_head,
    input wire [  NUM_ENTRY*ENTRY_W-1:0] en_chain,
    input wire [          NUM_ENTRY-1:0] chain_issue_ok,
    input wire [          NUM_ENTRY-1:0] gap_block,
    input wire [          NUM_ENTRY-1:0] issue_grant,
    input wire [NUM_ENTRY*NUM_ENTRY-1:0] older,
    input wire                           cq_room,
    input wire                           hold_claim,
    input wire                           is_valid,
    input wire [         `RFA_TRK_W-1:0] is_entry
);

  localparam integer COUNT_W = $clog2(BLOCKED_BOUND + 2);

  // CYCLES THE SAME HEAD HAS WAITED
  // A claim kept through a pick without completion-queue room is neither counted nor
  // taken as a break, and the same holds for the count of the oldest head below. The bound
  // is two picks above the 16 of a hold made on time, because a hold that waits for room
  // can also pass the held pick of the hold before it and one pick beside a scrub
  // reservation.
  reg [COUNT_W-1:0] blocked_reg;
  reg [`RFA_TRK_W-1:0] entry_reg;
  reg claim_reg;
  reg room_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      blocked_reg <= '0;
      claim_reg   <= 1'b0;
      room_reg    <= 1'b1;
    end else begin
      claim_reg <= tr_claim_valid;
      room_reg  <= cq_room;
      if (!tr_claim_valid) begin
        blocked_reg <= '0;
      end else if (!room_reg) begin
        blocked_reg <= blocked_reg;
      end else if (!claim_reg || (tr_claim_entry != entry_reg)) begin
        blocked_reg <= COUNT_W'(1);
      end else if (blocked_reg != '1) begin
        blocked_reg <= blocked_reg + 1'b1;
      end
    end
    entry_reg <= tr_claim_entry;
  end

  // OLDEST READY HEAD FROM THE ENTRIES
  // Worked out here rather than taken from the claim, so that a head the tracker fails to
  // report is still counted.
  logic [NUM_ENTRY-1:0] ready;
  logic [NUM_ENTRY-1:0] oldest;
  logic [  ENTRY_W-1:0] oldest_entry;

  always_comb begin
    oldest_entry = '0;
    for (int e = 0; e < NUM_ENTRY; e++) begin
      ready[e] = en_valid[e] && en_head[e] && chain_issue_ok[en_chain[e*ENTRY_W+:ENTRY_W]]
          && !gap_block[e];
    end
    for (int e = 0; e < NUM_ENTRY; e++) begin
      oldest[e] = ready[e] && !(|(ready & older[e*NUM_ENTRY+:NUM_ENTRY]));
      if (oldest[e]) oldest_entry = ENTRY_W'(e);
    end
  end

  wire kept = |(oldest & ~issue_grant);

  reg [COUNT_W-1:0] kept_reg;
  reg [ENTRY_W-1:0] kept_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kept_reg <= '0;
    end else if (!cq_room) begin
      kept_reg <= kept_reg;
    end else if (!kept) begin
      kept_reg <= '0;
    end else if ((kept_reg == '0) || (oldest_entry != kept_entry_reg)) begin
      kept_reg <= COUNT_W'(1);
    end else if (kept_reg != '1) begin
      kept_reg <= kept_reg + 1'b1;
    end
    if (cq_room) begin
      kept_entry_reg <= oldest_entry;
    end
  end

  // PROPERTIES
  a_blocked_head_issues :
  assert property (@(posedge clk) disable iff (!rst_n) int'(blocked_reg) <= BLOCKED_BOUND);

  a_oldest_head_issues :
  assert property (@(posedge clk) disable iff (!rst_n) int'(kept_reg) <= BLOCKED_BOUND);

  // CORNERS
  // The claim is a cycle old when the hold is made, so the head can issue in that cycle.
  c_hold_after_issue :
  cover property (@(posedge clk) disable iff (!rst_n)
      hold_claim ##1 (is_valid && (is_entry == entry_reg)));

  c_long_wait_ends :
  cover property (@(posedge clk) disable iff (!rst_n) int'(blocked_reg) >= 8 ##1 !tr_claim_valid);

  c_oldest_long_wait_ends :
  cover property (@(posedge clk) disable iff (!rst_n) int'(kept_reg) >= 8 ##1 !kept);

endmodule

bind rfa_top rfa_bank_claim_sva u_rfa_bank_claim_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .tr_claim_valid(tr_claim_valid),
    .tr_claim_entry(tr_claim_entry),
    .en_valid      (u_tracker.en_valid_reg),
    .en_head       (u_tracker.en_head_reg),
    .en_chain      (u_tracker.en_chain_reg),
    .chain_issue_ok(u_tracker.chain_issue_ok),
    .gap_block     (u_tracker.u_pick.gap_block),
    .issue_grant   (u_tracker.u_pick.issue_grant),
    .older         (u_tracker.u_pick.u_age.older_reg),
    .cq_room       (u_cache.u_issue.cq_room),
    .hold_claim    (u_cache.u_issue.hold_claim),
    .is_valid      (is_valid),
    .is_entry      (is_entry)
);
