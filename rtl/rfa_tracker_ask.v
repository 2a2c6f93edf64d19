// Chain requests of the tracker: issue, line, way wait and yield, with their registers.
`include "rfa_widths.vh"

module rfa_tracker_ask #(
    parameter integer NUM_ENTRY = `RFA_NUM_TRK,
    parameter integer ENTRY_W   = $clog2(NUM_ENTRY),
    parameter integer ASK_W     = 2,
    parameter integer LS_W      = 2,                  // chain line state
    parameter integer HOLD_W    = 2                   // chain hold state
) (
    input wire clk,
    input wire rst_n,

    // CHAIN TABLE
    input wire [            NUM_ENTRY-1:0] ch_valid_reg,
    input wire [NUM_ENTRY*`RFA_LINE_W-1:0] ch_line_reg,
    input wire [ NUM_ENTRY*`RFA_SET_W-1:0] ch_set_reg,
    input wire [ NUM_ENTRY*`RFA_WAY_W-1:0] ch_way_reg,
    input wire [            NUM_ENTRY-1:0] ch_has_way_reg,
    input wire [       NUM_ENTRY*LS_W-1:0] ch_state_reg,
    input wire [     NUM_ENTRY*HOLD_W-1:0] ch_hold_reg,
    input wire [            NUM_ENTRY-1:0] ch_head_valid_reg,

    // REQUESTS TO THE AGE PICKS
    output reg [      NUM_ENTRY-1:0] chain_issue_ok,
    output reg [NUM_ENTRY*ASK_W-1:0] chain_ask,

    // MISS REQUEST
    input  wire                    miss_pick_valid,
    input  wire [     ENTRY_W-1:0] miss_pick_chain,
    input  wire                    miss_other_valid,
    input  wire [     ENTRY_W-1:0] miss_other_chain,
    input  wire [`RFA_NUM_SET-1:0] ca_set_usable,
    input  wire                    ca_miss_ack,       // for the miss shown in the last cycle
    output wire                    miss_ack,
    output reg                     last_valid_reg,    // the miss shown in the last cycle
    output reg  [     ENTRY_W-1:0] last_chain_reg,
    output wire                    tr_miss_valid,
    output wire [ `RFA_LINE_W-1:0] tr_miss_line,
    output wire                    tr_miss_new,

    // SET PRESSURE
    input  wire                  wait_pick_valid,
    input  wire [   ENTRY_W-1:0] wait_pick_chain,
    input  wire                  yield_pick_any,
    input  wire [   ENTRY_W-1:0] yield_pick_chain,
    output wire                  tr_press_valid,
    output wire [`RFA_SET_W-1:0] tr_press_set,
    output wire [`RFA_WAY_W-1:0] tr_press_way,

    // READ-OUT SET
    input  wire [`RFA_SET_W-1:0] co_rdo_set,
    output wire                  tr_rdo_wait  // a chain of that set waits for a way
);

  `include "rfa_defs.vh"

  localparam integer N = NUM_ENTRY;
  localparam integer LINE_W = RFA_LINE_W;
  localparam integer SET_W = RFA_SET_W;
  localparam integer WAY_W = RFA_WAY_W;

  // Chain line and hold states
  localparam [LS_W-1:0] LS_READY = 2'd0;
  localparam [LS_W-1:0] LS_NEED = 2'd3;
  localparam [HOLD_W-1:0] HOLD_NONE = 2'd0;
  localparam [HOLD_W-1:0] HOLD_RUN = 2'd2;

  // Asking for a line, waiting for a way and offering a yield exclude each other, so the
  // entries read them as one code.
  localparam [ASK_W-1:0] ASK_NONE = 2'd0;
  localparam [ASK_W-1:0] ASK_LINE = 2'd1;
  localparam [ASK_W-1:0] ASK_WAIT = 2'd2;
  localparam [ASK_W-1:0] ASK_YIELD = 2'd3;

  // OUTPUT REGISTERS
  reg               miss_valid_reg;
  reg [ENTRY_W-1:0] miss_chain_reg;
  reg [ LINE_W-1:0] miss_line_reg;
  reg               miss_new_reg;
  reg               press_wait_valid_reg;
  reg [  SET_W-1:0] press_wait_set_reg;
  reg               press_valid_reg;
  reg [  SET_W-1:0] press_set_reg;
  reg [  WAY_W-1:0] press_way_reg;
  reg               rdo_wait_reg;

  assign miss_ack = ca_miss_ack && last_valid_reg;

  // PER-CHAIN TERMS
  reg [N-1:0] line_ready;  // valid, line held
  reg [N-1:0] line_needed;  // valid with a head, asking for a line
  reg [N-1:0] hold_free;
  reg [N-1:0] set_usable;
  reg [N-1:0] on_press_set;

  always @(*) begin : chain_terms
    integer c;
    for (c = 0; c < N; c = c + 1) begin
      line_ready[c] = ch_valid_reg[c] && (ch_state_reg[c*LS_W+:LS_W] == LS_READY);
      line_needed[c] = ch_valid_reg[c] && (ch_state_reg[c*LS_W+:LS_W] == LS_NEED)
          && ch_head_valid_reg[c];
      hold_free[c] = (ch_hold_reg[c*HOLD_W+:HOLD_W] == HOLD_NONE);
      set_usable[c] = ca_set_usable[ch_set_reg[c*SET_W+:SET_W]];
      on_press_set[c] = (ch_set_reg[c*SET_W+:SET_W] == press_wait_set_reg);
    end
  end

  // CHAIN ELIGIBILITY
  reg [N-1:0] chain_need_ok;
  reg [N-1:0] chain_wait;
  reg [N-1:0] chain_yield_ok;

  always @(*) begin : chain_eligibility
    integer c;
    for (c = 0; c < N; c = c + 1) begin
      chain_issue_ok[c] = ch_valid_reg[c] && (ch_state_reg[c*LS_W+:LS_W] == LS_READY)
          && (hold_free[c] || (ch_hold_reg[c*HOLD_W+:HOLD_W] == HOLD_RUN));
      chain_need_ok[c] = line_needed[c] && (set_usable[c] || ch_has_way_reg[c]);
      chain_wait[c] = line_needed[c] && !ch_has_way_reg[c] && !set_usable[c];
      chain_yield_ok[c] = press_wait_valid_reg && line_ready[c] && ch_has_way_reg[c]
          && ch_head_valid_reg[c] && hold_free[c] && on_press_set[c];
      if (chain_need_ok[c]) begin
        chain_ask[c*ASK_W+:ASK_W] = ASK_LINE;
      end else if (chain_wait[c]) begin
        chain_ask[c*ASK_W+:ASK_W] = ASK_WAIT;
      end else if (chain_yield_ok[c]) begin
        chain_ask[c*ASK_W+:ASK_W] = ASK_YIELD;
      end else begin
        chain_ask[c*ASK_W+:ASK_W] = ASK_NONE;
      end
    end
  end

  // CHAINS WITHOUT A WAY ON THE READ-OUT SET
  reg rdo_wait_any;

  always @(*) begin : rdo_wait_match
    integer c;
    rdo_wait_any = 1'b0;
    for (c = 0; c < N; c = c + 1) begin
      rdo_wait_any = rdo_wait_any || (line_needed[c] && !ch_has_way_reg[c]
          && (ch_set_reg[c*SET_W+:SET_W] == co_rdo_set));
    end
  end

  // The oldest head of a chain running on the waiting set is named for the yield.
  wire yield_pick_valid = yield_pick_any && !ca_set_usable[press_wait_set_reg];

  // NEXT MISS
  // The cache takes only a miss that is not new, so a new one is shown again while its
  // chain needs a line. Otherwise the oldest miss is picked both with and without the one
  // shown in the last cycle, and the acknowledge of that one selects.
  wire miss_keep = miss_valid_reg && miss_new_reg && line_needed[miss_chain_reg];
  wire miss_valid_next = miss_keep || (miss_ack ? miss_other_valid : miss_pick_valid);
  wire [ENTRY_W-1:0] miss_chain_next = miss_keep ? miss_chain_reg
      : (miss_ack ? miss_other_chain : miss_pick_chain);
  wire miss_new_next = miss_valid_next && !(miss_valid_reg && (miss_chain_next == miss_chain_reg));

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      miss_valid_reg       <= 1'b0;
      miss_new_reg         <= 1'b0;
      last_valid_reg       <= 1'b0;
      press_wait_valid_reg <= 1'b0;
      press_valid_reg      <= 1'b0;
      rdo_wait_reg         <= 1'b0;
    end else begin
      miss_valid_reg       <= miss_valid_next;
      miss_new_reg         <= miss_new_next;
      last_valid_reg       <= miss_valid_reg;
      press_wait_valid_reg <= wait_pick_valid;
      press_valid_reg      <= press_wait_valid_reg && yield_pick_valid;
      rdo_wait_reg         <= rdo_wait_any;
    end
  end

  always @(posedge clk) begin
    miss_chain_reg <= miss_chain_next;
    miss_line_reg <= ch_line_reg[miss_chain_next*LINE_W+:LINE_W];
    last_chain_reg <= miss_chain_reg;
    press_wait_set_reg <= ch_set_reg[wait_pick_chain*SET_W+:SET_W];
    press_set_reg <= press_wait_set_reg;
    press_way_reg <= ch_way_reg[yield_pick_chain*WAY_W+:WAY_W];
  end

  // OUTPUTS
  assign tr_miss_valid  = miss_valid_reg;
  assign tr_miss_line   = miss_line_reg;
  assign tr_miss_new    = miss_new_reg;
  assign tr_press_valid = press_valid_reg;
  assign tr_press_set   = press_set_reg;
  assign tr_press_way   = press_way_reg;
  assign tr_rdo_wait    = rdo_wait_reg;

endmodule
