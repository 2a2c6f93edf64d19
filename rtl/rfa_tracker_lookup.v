// Line CAM, lookup state and I2 registers of the tracker chain table.
`include "rfa_widths.vh"

module rfa_tracker_lookup #(
    parameter integer NUM_ENTRY   = `RFA_NUM_TRK,
    parameter integer ENTRY_W     = $clog2(NUM_ENTRY),
    parameter integer WAY_STATE_W = 3,
    parameter integer NUM_EVENT   = 3,
    parameter integer LS_W        = 2,                  // chain line state
    parameter integer HOLD_W      = 2                   // chain hold state
) (
    input wire clk,
    input wire rst_n,

    // LINE LOOKUP (I1)
    input wire                   lk_valid,
    input wire [`RFA_LINE_W-1:0] lk_line,
    input wire                   lk_alloc,
    input wire                   ca_lk_hit,
    input wire [ `RFA_SET_W-1:0] ca_lk_set,
    input wire [ `RFA_WAY_W-1:0] ca_lk_way,
    input wire [WAY_STATE_W-1:0] ca_lk_state,

    // CACHE EVENTS
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [           NUM_EVENT-1:0] ca_ev_valid,
    input wire [NUM_EVENT*`RFA_SET_W-1:0] ca_ev_set,
    input wire [NUM_EVENT*`RFA_WAY_W-1:0] ca_ev_way,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                            ca_ev_lost_yield,

    // CHAIN TABLE
    input wire                             alloc_valid,
    input wire [            NUM_ENTRY-1:0] ch_valid_reg,
    input wire [NUM_ENTRY*`RFA_LINE_W-1:0] ch_line_reg,
    input wire [            NUM_ENTRY-1:0] end_pick_onehot, // chain released this cycle

    // I1 RESULT
    output wire [NUM_ENTRY-1:0] i1_hold_chain,   // a request joins this chain now
    output wire                 chain_avail_any, // a chain slot is free for the next request

    // I2 REGISTERS
    output reg                   i2_start_reg,    // it starts a chain
    output reg [    ENTRY_W-1:0] i2_chain_reg,
    output reg [`RFA_LINE_W-1:0] i2_line_reg,
    output reg [ `RFA_SET_W-1:0] i2_set_reg,
    output reg [ `RFA_WAY_W-1:0] i2_way_reg,
    output reg                   i2_has_way_reg,
    output reg [       LS_W-1:0] i2_state_reg,
    output reg [     HOLD_W-1:0] i2_hold_reg
);

  `include "rfa_defs.vh"

  localparam integer N = NUM_ENTRY;
  localparam integer LINE_W = RFA_LINE_W;
  localparam integer SET_W = RFA_SET_W;
  localparam integer WAY_W = RFA_WAY_W;
  localparam [N-1:0] ONE_CHAIN = {{(N - 1) {1'b0}}, 1'b1};

  // Tag states as the cache reports them
  localparam [WAY_STATE_W-1:0] TAG_INV = RFA_WS_INV;
  localparam [WAY_STATE_W-1:0] TAG_PEND = RFA_WS_PEND;
  localparam [WAY_STATE_W-1:0] TAG_VALID = RFA_WS_VALID;
  localparam [WAY_STATE_W-1:0] TAG_HELD = RFA_WS_HELD;
  localparam [WAY_STATE_W-1:0] TAG_SNOOPED = RFA_WS_SNOOPED;
  localparam [WAY_STATE_W-1:0] TAG_REACQ = RFA_WS_REACQ;

  // Cache event channels
  localparam integer EV_FILL = 0;
  localparam integer EV_LOST = 1;

  // Chain line and hold states
  localparam [LS_W-1:0] LS_READY = 2'd0;
  localparam [LS_W-1:0] LS_FILL = 2'd1;
  localparam [LS_W-1:0] LS_LOST = 2'd2;
  localparam [LS_W-1:0] LS_NEED = 2'd3;
  localparam [HOLD_W-1:0] HOLD_NONE = 2'd0;
  localparam [HOLD_W-1:0] HOLD_DONE = 2'd3;

  // INDEX ENCODERS
  // A one-hot vector is encoded by OR, which is shallower than a priority chain. Two set
  // bits would give a mix of both indices, so it only gets vectors with at most one set.
  function [ENTRY_W-1:0] encode;
    input [N-1:0] onehot;
    integer bit_index;
    begin
      encode = {ENTRY_W{1'b0}};
      for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
        encode = encode | ({ENTRY_W{onehot[bit_index]}} & bit_index[ENTRY_W-1:0]);
      end
    end
  endfunction

  function [ENTRY_W-1:0] lowest;
    input [N-1:0] vector;
    begin
      lowest = encode(vector & (~vector + ONE_CHAIN));
    end
  endfunction

  reg [ENTRY_W-1:0] chain_pick_reg;  // chain slot for the next I1 request

  // LINE CAM WITH THE I2 BYPASS
  reg [N-1:0] cam_hit;

  always @(*) begin : cam_compare
    integer c;
    for (c = 0; c < N; c = c + 1) begin
      cam_hit[c] = ch_valid_reg[c] && (ch_line_reg[c*LINE_W+:LINE_W] == lk_line);
    end
  end

  wire bypass_hit = alloc_valid && i2_start_reg && (i2_line_reg == lk_line);
  wire [ENTRY_W-1:0] lk_chain = bypass_hit ? i2_chain_reg : encode(cam_hit);
  wire i1_take = lk_valid && lk_alloc;

  wire lk_hit = (|cam_hit) || bypass_hit;
  assign i1_hold_chain = (i1_take && !bypass_hit) ? cam_hit : {N{1'b0}};

  // LOOKUP STATE FOR A NEW CHAIN
  // Events of the I1 cycle are applied here, and those of the I2 cycle in the chain update.
  reg [LS_W-1:0] lk_state;
  reg [HOLD_W-1:0] lk_hold;
  reg lk_has_way;

  wire              fill_on_lookup = ca_ev_valid[EV_FILL]
      && (ca_ev_set[EV_FILL*SET_W+:SET_W] == ca_lk_set)
      && (ca_ev_way[EV_FILL*WAY_W+:WAY_W] == ca_lk_way);
  wire lost_on_lookup = ca_ev_valid[EV_LOST]
      && (ca_ev_set[EV_LOST*SET_W+:SET_W] == ca_lk_set)
      && (ca_ev_way[EV_LOST*WAY_W+:WAY_W] == ca_lk_way);

  always @(*) begin
    lk_has_way = ca_lk_hit && (ca_lk_state != TAG_INV);
    lk_hold = HOLD_NONE;
    lk_state = LS_NEED;
    if (ca_lk_hit) begin
      case (ca_lk_state)
        TAG_VALID: lk_state = LS_READY;
        TAG_PEND:  lk_state = LS_FILL;
        TAG_HELD, TAG_SNOOPED: begin
          lk_state = LS_LOST;
          lk_hold  = HOLD_DONE;
        end
        TAG_REACQ: lk_state = LS_NEED;
        default:   lk_state = LS_NEED;
      endcase
    end
    if (lk_has_way && fill_on_lookup && (lk_state == LS_FILL)) begin
      lk_state = LS_READY;
    end
    if (lk_has_way && lost_on_lookup && ((lk_state == LS_READY) || (lk_state == LS_LOST))) begin
      lk_state = LS_NEED;
      lk_hold  = HOLD_NONE;
      if (ca_ev_lost_yield) begin
        lk_has_way = 1'b0;
      end
    end
  end

  // FREE CHAIN SLOT FOR THE NEXT REQUEST
  // The slots that are free without this cycle's chain end are encoded from registers,
  // and the end, which comes late from the hold and lookup matches, is merged last.
  wire i1_start = i1_take && !lk_hit;
  wire [N-1:0] pick_onehot = ONE_CHAIN << chain_pick_reg;
  wire [        N-1:0] start_onehot = (alloc_valid && i2_start_reg)
      ? (ONE_CHAIN << i2_chain_reg) : {N{1'b0}};
  wire [N-1:0] taken_onehot = i1_start ? pick_onehot : {N{1'b0}};
  wire [N-1:0] free_before = ~ch_valid_reg & ~start_onehot;
  wire [N-1:0] free_left = free_before & ~pick_onehot;
  wire [ENTRY_W-1:0] free_before_low = lowest(free_before);
  wire [ENTRY_W-1:0] free_left_low = lowest(free_left);
  wire free_any = i1_start ? |free_left : |free_before;
  wire [ENTRY_W-1:0] free_low = i1_start ? free_left_low : free_before_low;
  wire [ENTRY_W-1:0] end_chain = encode(end_pick_onehot);
  wire end_free = |(end_pick_onehot & ~taken_onehot);
  wire end_first = end_free && (!free_any || (end_chain < free_low));
  wire [ENTRY_W-1:0] chain_pick_next = end_first ? end_chain : free_low;

  assign chain_avail_any = free_any || end_free;

  // I2 REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      i2_start_reg   <= 1'b0;
      i2_chain_reg   <= {ENTRY_W{1'b0}};
      i2_has_way_reg <= 1'b0;
      i2_state_reg   <= LS_NEED;
      i2_hold_reg    <= HOLD_NONE;
      chain_pick_reg <= {ENTRY_W{1'b0}};
    end else begin
      i2_start_reg   <= !lk_hit;
      i2_chain_reg   <= lk_hit ? lk_chain : chain_pick_reg;
      i2_has_way_reg <= lk_has_way;
      i2_state_reg   <= lk_state;
      i2_hold_reg    <= lk_hold;
      chain_pick_reg <= chain_pick_next;
    end
  end

  always @(posedge clk) begin
    i2_line_reg <= lk_line;
    i2_set_reg  <= ca_lk_set;
    i2_way_reg  <= ca_lk_way;
  end

endmodule
