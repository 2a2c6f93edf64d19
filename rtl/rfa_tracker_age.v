// Age matrix over the tracker entries with four oldest-first pickers.
module rfa_tracker_age (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        alloc_valid,
    input  wire [ 5:0] alloc_entry,
    input  wire [63:0] entry_valid,
    input  wire [63:0] issue_request,
    input  wire [63:0] miss_request,
    input  wire [63:0] wait_request,
    input  wire [63:0] yield_request,
    output wire [63:0] issue_grant,
    output wire [63:0] miss_grant,
    output wire [63:0] wait_grant,
    output wire [63:0] yield_grant
);

  `include "rfa_defs.vh"

  // Row i holds the entries that are older than entry i.
  reg [RFA_NUM_TRK*RFA_NUM_TRK-1:0] older_reg;
  reg [RFA_NUM_TRK*RFA_NUM_TRK-1:0] older_next;

  integer row;

  // MATRIX UPDATE
  always @(*) begin
    older_next = older_reg;
    for (row = 0; row < RFA_NUM_TRK; row = row + 1) begin
      if (alloc_valid) begin
        older_next[row*RFA_NUM_TRK+{26'd0, alloc_entry}] = 1'b0;
      end
    end
    if (alloc_valid) begin
      older_next[alloc_entry*RFA_NUM_TRK+:RFA_NUM_TRK] = entry_valid & ~(64'd1 << alloc_entry);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg <= {RFA_NUM_TRK * RFA_NUM_TRK{1'b0}};
    end else begin
      older_reg <= older_next;
    end
  end

  // OLDEST REQUEST
  genvar i;
  generate
    for (i = 0; i < RFA_NUM_TRK; i = i + 1) begin : g_pick
      wire [RFA_NUM_TRK-1:0] older_row = older_reg[i*RFA_NUM_TRK+:RFA_NUM_TRK];
      assign issue_grant[i] = issue_request[i] && !(|(issue_request & older_row));
      assign miss_grant[i]  = miss_request[i] && !(|(miss_request & older_row));
      assign wait_grant[i]  = wait_request[i] && !(|(wait_request & older_row));
      assign yield_grant[i] = yield_request[i] && !(|(yield_request & older_row));
    end
  endgenerate

endmodule
