// Assertions for rfa_tracker_age.
module rfa_tracker_age_sva #(
    parameter integer NUM_ENTRY = 64,
    parameter integer ENTRY_W   = 6
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 alloc_valid,
    input wire [  ENTRY_W-1:0] alloc_entry,
    input wire [NUM_ENTRY-1:0] entry_valid,
    input wire [NUM_ENTRY-1:0] issue_request,
    input wire [NUM_ENTRY-1:0] issue_grant,
    input wire [NUM_ENTRY-1:0] wait_grant,
    input wire [NUM_ENTRY-1:0] yield_grant
);

  a_alloc_new_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !entry_valid[alloc_entry]);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue_grant));

  a_wait_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wait_grant));

  a_yield_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(yield_grant));

  // The order among valid requesters is total, so some request always wins.
  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((issue_request & entry_valid) != '0) |-> (issue_grant != '0));

endmodule

bind rfa_tracker_age rfa_tracker_age_sva #(
    .NUM_ENTRY(NUM_ENTRY),
    .ENTRY_W  (ENTRY_W)
) u_rfa_tracker_age_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (alloc_valid),
    .alloc_entry  (alloc_entry),
    .entry_valid  (entry_valid),
    .issue_request(issue_request),
    .issue_grant  (issue_grant),
    .wait_grant   (wait_grant),
    .yield_grant  (yield_grant)
);
