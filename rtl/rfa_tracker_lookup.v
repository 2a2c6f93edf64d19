// Line CAM, request stages I2 and I3 and chain slot pick of the tracker chain table.
`include "rfa_widths.vh"

module rfa_tracker_lookup #(
    parameter integer NUM_ENTRY   = `RFA_NUM_TRK,
    parameter integer ENTRY_W     = $clog2(NUM_ENTRY),
    parameter integer WAY_STATE_W = 3,
    parameter integer LS_W        = 2,                  // chain line state
    parameter integer HOLD_W      = 2                   // chain hold state
) (
    input wire clk,
    input wire rst_n,

    // LINE LOOKUP (I1)
    input wire                   lk_valid,
    input wire [`RFA_LINE_W-1:0] lk_line,

    // LOOKUP RECORD OF THE CACHE (I3)
    input wire                   ca_lk_hit,
    input wire [WAY_STATE_W-1:0] ca_lk_state,

    // ADMISSION (I2) AND ALLOCATION (I3)
    input wire lk_admit,
    input wire alloc_valid,

    // CHAIN TABLE
    input wire [            NUM_ENTRY-1:0] ch_valid_reg,
    input wire [NUM_ENTRY*`RFA_LINE_W-1:0] ch_line_reg,
    input wire [            NUM_ENTRY-1:0] end_pick_onehot, // chain released this cycle

    // LOOKUP THAT HOLDS A CHAIN
    output wire [NUM_ENTRY-1:0] i2_hold_chain,
    output wire                 chain_avail_one,  // chain slots free after this cycle
    output wire                 chain_avail_two,

    // I3 REGISTERS AND THE STATE OF A NEW CHAIN
    output reg                    i3_start_reg,  // the allocation starts a chain
    output reg  [`RFA_LINE_W-1:0] i3_line_reg,
    output wire [    ENTRY_W-1:0] i3_chain,
    output reg                    i3_has_way,
    output reg  [       LS_W-1:0] i3_state,
    output reg  [     HOLD_W-1:0] i3_hold
);

  `include "rfa_defs.vh"

  localparam integer N = NUM_ENTRY;
  localparam integer LINE_W = RFA_LINE_W;
  localparam [N-1:0] ONE_CHAIN = {{(N - 1) {1'b0}}, 1'b1};

  // Tag states as the cache reports them
  localparam [WAY_STATE_W-1:0] TAG_INV = RFA_WS_INV;
  localparam [WAY_STATE_W-1:0] TAG_PEND = RFA_WS_PEND;
  localparam [WAY_STATE_W-1:0] TAG_VALID = RFA_WS_VALID;
  localparam [WAY_STATE_W-1:0] TAG_HELD = RFA_WS_HELD;
  localparam [WAY_STATE_W-1:0] TAG_SNOOPED = RFA_WS_SNOOPED;
  localparam [WAY_STATE_W-1:0] TAG_REACQ = RFA_WS_REACQ;

  // Chain line and hold states
  localparam [LS_W-1:0] LS_READY = 2'd0;
  localparam [LS_W-1:0] LS_FILL = 2'd1;
  localparam [LS_W-1:0] LS_LOST = 2'd2;
  localparam [LS_W-1:0] LS_NEED = 2'd3;
  localparam [HOLD_W-1:0] HOLD_NONE = 2'd0;
  localparam [HOLD_W-1:0] HOLD_DONE = 2'd3;

  // I2 AND I3 REGISTERS
  reg               i2_valid_reg;
  reg               i2_hit_reg;  // a chain of the line exists or starts in I3
  reg [ENTRY_W-1:0] i2_chain_reg;
  reg [ LINE_W-1:0] i2_line_reg;
  reg [ENTRY_W-1:0] i3_chain_reg;  // the chain a joining allocation links into
  reg [ENTRY_W-1:0] chain_pick_reg;  // chain slot of a start in I3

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

  // LINE CAM WITH THE I3 COMPARE
  // A chain started by the allocation of this cycle is in the CAM only from the next one,
  // so its line is compared here as well.
  reg [N-1:0] cam_hit;

  always @(*) begin : cam_compare
    integer c;
    for (c = 0; c < N; c = c + 1) begin
      cam_hit[c] = ch_valid_reg[c] && (ch_line_reg[c*LINE_W+:LINE_W] == lk_line);
    end
  end

  wire i3_new = alloc_valid && i3_start_reg;
  wire i1_joins_i3 = i3_new && (i3_line_reg == lk_line);
  wire lk_hit = (|cam_hit) || i1_joins_i3;
  wire [ENTRY_W-1:0] lk_chain = i1_joins_i3 ? chain_pick_reg : encode(cam_hit);

  // I2 CHAIN CHECK AND COMPARE WITH THE I3 ALLOCATION
  // A chain may end while a lookup that hit it is in I1, because admission is decided only
  // in I2. Such a request starts a new chain, and its pin is set after the end is applied.
  wire i2_hit_live = i2_hit_reg && ch_valid_reg[i2_chain_reg];
  wire i2_joins_i3 = i3_new && !i2_hit_live && (i3_line_reg == i2_line_reg);

  assign i3_chain = i3_start_reg ? chain_pick_reg : i3_chain_reg;

  // LOOKUP THAT HOLDS A CHAIN
  // Only a request that rfa_ingress admits keeps its chain from ending, so requests that
  // are answered RETRY or merged never hold an empty chain and the pin of its way.
  assign i2_hold_chain = (i2_valid_reg && i2_hit_live && lk_admit)
      ? (ONE_CHAIN << i2_chain_reg) : {N{1'b0}};

  // STATE OF A NEW CHAIN
  // The events of I3 are applied in the chain update, as for chains in the table.
  always @(*) begin
    i3_has_way = ca_lk_hit && (ca_lk_state != TAG_INV);
    i3_hold = HOLD_NONE;
    i3_state = LS_NEED;
    if (ca_lk_hit) begin
      case (ca_lk_state)
        TAG_VALID: i3_state = LS_READY;
        TAG_PEND:  i3_state = LS_FILL;
        TAG_HELD, TAG_SNOOPED: begin
          i3_state = LS_LOST;
          i3_hold  = HOLD_DONE;
        end
        TAG_REACQ: i3_state = LS_NEED;
        default:   i3_state = LS_NEED;
      endcase
    end
  end

  // FREE CHAIN SLOT FOR THE NEXT ALLOCATION
  // The slots that are free without this cycle's chain end are encoded from registers,
  // and the end, which comes late from the hold and lookup matches, is merged last.
  wire [N-1:0] start_onehot = i3_new ? (ONE_CHAIN << chain_pick_reg) : {N{1'b0}};
  wire [N-1:0] free_before = ~ch_valid_reg & ~start_onehot;
  wire [N-1:0] free_low_onehot = free_before & (~free_before + ONE_CHAIN);
  wire free_any = |free_before;
  wire free_two = |(free_before & ~free_low_onehot);
  wire [ENTRY_W-1:0] free_low = encode(free_low_onehot);
  wire [ENTRY_W-1:0] end_chain = encode(end_pick_onehot);
  wire end_free = |end_pick_onehot;
  wire end_first = end_free && (!free_any || (end_chain < free_low));
  wire [ENTRY_W-1:0] chain_pick_next = end_first ? end_chain : free_low;

  assign chain_avail_one = free_any || end_free;
  assign chain_avail_two = free_two || (free_any && end_free);

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      i2_valid_reg   <= 1'b0;
      i2_hit_reg     <= 1'b0;
      i2_chain_reg   <= {ENTRY_W{1'b0}};
      i3_start_reg   <= 1'b0;
      i3_chain_reg   <= {ENTRY_W{1'b0}};
      chain_pick_reg <= {ENTRY_W{1'b0}};
    end else begin
      i2_valid_reg   <= lk_valid;
      i2_hit_reg     <= lk_hit;
      i2_chain_reg   <= lk_chain;
      i3_start_reg   <= !(i2_hit_live || i2_joins_i3);
      i3_chain_reg   <= i2_joins_i3 ? chain_pick_reg : i2_chain_reg;
      chain_pick_reg <= chain_pick_next;
    end
  end

  always @(posedge clk) begin
    i2_line_reg <= lk_line;
    i3_line_reg <= i2_line_reg;
  end

endmodule
