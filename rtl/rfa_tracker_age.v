// Age matrix over the tracker entries with six oldest-first pickers.
`include "rfa_widths.vh"

module rfa_tracker_age #(
    parameter integer NUM_ENTRY = `RFA_NUM_TRK,
    parameter integer ENTRY_W   = $clog2(NUM_ENTRY)
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 alloc_valid,
    input  wire [  ENTRY_W-1:0] alloc_entry,
    input  wire [NUM_ENTRY-1:0] entry_valid,
    input  wire [NUM_ENTRY-1:0] issue_request,
    input  wire [NUM_ENTRY-1:0] miss_request,
    input  wire [NUM_ENTRY-1:0] miss_other_request,
    input  wire [NUM_ENTRY-1:0] wait_request,
    input  wire [NUM_ENTRY-1:0] yield_request,
    input  wire [NUM_ENTRY-1:0] ready_request,
    output wire [NUM_ENTRY-1:0] issue_grant,
    output wire [NUM_ENTRY-1:0] miss_grant,
    output wire [NUM_ENTRY-1:0] miss_other_grant,
    output wire [NUM_ENTRY-1:0] wait_grant,
    output wire [NUM_ENTRY-1:0] yield_grant,
    output wire [NUM_ENTRY-1:0] ready_grant
);

  `include "rfa_defs.vh"

  localparam integer MATRIX_W = NUM_ENTRY * NUM_ENTRY;

  // Row i holds the entries that are older than entry i.
  reg [ MATRIX_W-1:0] older_reg;
  reg [ MATRIX_W-1:0] older_next;

  // MATRIX UPDATE
  // A new entry is younger than every valid entry and older than none.
  reg [NUM_ENTRY-1:0] alloc_here;

  always @(*) begin : alloc_decode
    integer e;
    for (e = 0; e < NUM_ENTRY; e = e + 1) begin
      alloc_here[e] = alloc_valid && (alloc_entry == e[ENTRY_W-1:0]);
    end
  end

  genvar r;
  generate
    for (r = 0; r < NUM_ENTRY; r = r + 1) begin : g_row
      always @(*) begin : row_update
        integer column;
        for (column = 0; column < NUM_ENTRY; column = column + 1) begin
          if (alloc_here[r]) begin
            older_next[r*NUM_ENTRY+column] = entry_valid[column] && (column != r);
          end else if (alloc_here[column]) begin
            older_next[r*NUM_ENTRY+column] = 1'b0;
          end else begin
            older_next[r*NUM_ENTRY+column] = older_reg[r*NUM_ENTRY+column];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg <= {MATRIX_W{1'b0}};
    end else begin
      older_reg <= older_next;
    end
  end

  // OLDEST REQUEST
  genvar i;
  generate
    for (i = 0; i < NUM_ENTRY; i = i + 1) begin : g_pick
      wire [NUM_ENTRY-1:0] older_row = older_reg[i*NUM_ENTRY+:NUM_ENTRY];
      assign issue_grant[i] = issue_request[i] && !(|(issue_request & older_row));
      assign miss_grant[i] = miss_request[i] && !(|(miss_request & older_row));
      assign miss_other_grant[i] = miss_other_request[i] && !(|(miss_other_request & older_row));
      assign wait_grant[i] = wait_request[i] && !(|(wait_request & older_row));
      assign yield_grant[i] = yield_request[i] && !(|(yield_request & older_row));
      assign ready_grant[i] = ready_request[i] && !(|(ready_request & older_row));
    end
  endgenerate

endmodule
