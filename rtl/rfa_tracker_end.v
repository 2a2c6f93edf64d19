// Hold and timeout matches, chain release and hold-done picks of the tracker chain table.
`include "rfa_widths.vh"

module rfa_tracker_end #(
    parameter integer NUM_ENTRY = `RFA_NUM_TRK,
    parameter integer ENTRY_W   = $clog2(NUM_ENTRY),
    parameter integer NUM_HOLD  = 2,
    parameter integer COUNT_W   = $clog2(NUM_ENTRY + 1)
) (
    input wire clk,
    input wire rst_n,

    // CHAIN TABLE
    input wire [           NUM_ENTRY-1:0] ch_valid_reg,
    input wire [NUM_ENTRY*`RFA_SET_W-1:0] ch_set_reg,
    input wire [NUM_ENTRY*`RFA_WAY_W-1:0] ch_way_reg,
    input wire [           NUM_ENTRY-1:0] ch_has_way_reg,
    input wire [           NUM_ENTRY-1:0] ch_has_way_next,
    input wire [           NUM_ENTRY-1:0] ch_fill_wait,     // waits for FILL_DONE
    input wire [   NUM_ENTRY*COUNT_W-1:0] ch_live_reg,
    input wire [           NUM_ENTRY-1:0] ch_done_req_reg,
    input wire [           NUM_ENTRY-1:0] ch_hold_ack_reg,

    // I3 ALLOCATION AND THE I2 LOOKUP THAT HOLDS A CHAIN
    input wire                  alloc_valid,
    input wire                  i3_start_reg,
    input wire [   ENTRY_W-1:0] i3_chain,
    input wire [`RFA_SET_W-1:0] start_set,
    input wire [`RFA_WAY_W-1:0] start_way,
    input wire                  start_has_way,
    input wire [ NUM_ENTRY-1:0] i2_hold_chain,

    // HOLD AND TIMEOUT MESSAGES
    input wire [           NUM_HOLD-1:0] ca_hold_valid,
    input wire [NUM_HOLD*`RFA_SET_W-1:0] ca_hold_set,
    input wire [NUM_HOLD*`RFA_WAY_W-1:0] ca_hold_way,
    input wire                           co_hold_valid,
    input wire [         `RFA_SET_W-1:0] co_hold_set,
    input wire [         `RFA_WAY_W-1:0] co_hold_way,
    input wire                           co_tmo_valid,
    input wire [         `RFA_SET_W-1:0] co_tmo_set,
    input wire [         `RFA_WAY_W-1:0] co_tmo_way,

    // MATCHES AND PICKS
    output reg  [NUM_ENTRY-1:0] hold_hit,
    output reg  [NUM_ENTRY-1:0] arm_hit,
    output reg  [NUM_ENTRY-1:0] tmo_hit,
    output wire                 tmo_any,          // a timeout removes the queued entries
    output wire [  ENTRY_W-1:0] tmo_chain,        // of this chain
    output wire [NUM_ENTRY-1:0] end_pick_onehot,
    output wire [NUM_ENTRY-1:0] hold_direct,      // hold on an empty chain, done sent at once
    output wire                 done_load,
    output wire [NUM_ENTRY-1:0] done_pick_onehot,

    // CHAIN END
    output wire                  tr_chain_end_valid,
    output wire [`RFA_SET_W-1:0] tr_chain_end_set,
    output wire [`RFA_WAY_W-1:0] tr_chain_end_way,

    // HOLD DONE
    output wire                  tr_hold_done_valid,
    output wire [`RFA_SET_W-1:0] tr_hold_done_set,
    output wire [`RFA_WAY_W-1:0] tr_hold_done_way
);

  `include "rfa_defs.vh"

  localparam integer N = NUM_ENTRY;
  localparam integer SET_W = RFA_SET_W;
  localparam integer WAY_W = RFA_WAY_W;
  localparam [N-1:0] ONE_CHAIN = {{(N - 1) {1'b0}}, 1'b1};

  // Hold sources
  localparam integer HOLD_SNOOP = 0;
  localparam integer HOLD_YIELD = 1;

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

  // CHAIN MATCHES
  // A chain started in I3 is matched with its lookup record.
  reg [    N-1:0] chain_empty;  // from registers, no done owed
  reg [    N-1:0] end_candidate;
  reg             match_start;
  reg             match_valid;
  reg [SET_W-1:0] match_set;
  reg [WAY_W-1:0] match_way;
  reg             match_has_way;
  reg             snoop_arm;
  reg             yield_arm;

  always @(*) begin : chain_match
    integer c;
    hold_hit = {N{1'b0}};
    arm_hit = {N{1'b0}};
    tmo_hit = {N{1'b0}};
    end_candidate = {N{1'b0}};
    for (c = 0; c < N; c = c + 1) begin
      match_start = alloc_valid && i3_start_reg && (i3_chain == c[ENTRY_W-1:0]);
      match_valid = ch_valid_reg[c] || match_start;
      match_set = match_start ? start_set : ch_set_reg[c*SET_W+:SET_W];
      match_way = match_start ? start_way : ch_way_reg[c*WAY_W+:WAY_W];
      match_has_way = match_start ? start_has_way : ch_has_way_reg[c];

      snoop_arm = ca_hold_valid[HOLD_SNOOP]
          && (ca_hold_set[HOLD_SNOOP*SET_W+:SET_W] == match_set)
          && (ca_hold_way[HOLD_SNOOP*WAY_W+:WAY_W] == match_way);
      yield_arm = ca_hold_valid[HOLD_YIELD]
          && (ca_hold_set[HOLD_YIELD*SET_W+:SET_W] == match_set)
          && (ca_hold_way[HOLD_YIELD*WAY_W+:WAY_W] == match_way);

      hold_hit[c] = match_valid && match_has_way && co_hold_valid
          && (co_hold_set == match_set) && (co_hold_way == match_way);
      arm_hit[c] = match_valid && match_has_way && (snoop_arm || yield_arm);
      tmo_hit[c] = match_valid && match_has_way && co_tmo_valid
          && (co_tmo_set == match_set) && (co_tmo_way == match_way);

      // a chain with no entries left is released unless an admitted request joins it
      // A chain emptied by a miss timeout is kept until its fill. A snoop on the PEND way
      // then always finds it and counts the resends that link behind it at FILL_DONE,
      // which a chain started later from the lookup record could not do. A hold request
      // does not keep an empty chain, because its done is sent at once.
      chain_empty[c] = ch_valid_reg[c] && (ch_live_reg[c*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}})
          && !ch_done_req_reg[c] && !ch_fill_wait[c];
      end_candidate[c] = chain_empty[c] && !(alloc_valid && (i3_chain == c[ENTRY_W-1:0]))
          && !i2_hold_chain[c];
    end
  end

  // ROTATING END PICK
  // The first candidate after the last ended chain ends, or the lowest one when none is
  // above it. Each chain passed over lies between the last end and the waiting chain, so a
  // candidate ends within NUM_ENTRY - 1 passes.
  reg [ENTRY_W-1:0] end_last_reg;
  reg [      N-1:0] after_last;

  always @(*) begin : after_last_decode
    integer c;
    for (c = 0; c < N; c = c + 1) begin
      after_last[c] = c[ENTRY_W-1:0] > end_last_reg;
    end
  end

  wire [N-1:0] end_above = end_candidate & after_last;
  wire [N-1:0] above_onehot = end_above & (~end_above + ONE_CHAIN);
  wire [N-1:0] lowest_onehot = end_candidate & (~end_candidate + ONE_CHAIN);
  wire         end_any = |end_candidate;

  assign end_pick_onehot = (|end_above) ? above_onehot : lowest_onehot;

  // RELEASE AND DONE PICKS
  // The done of a hold on no chain or on an empty one goes back in the next cycle, ahead of
  // the done requests, also when a request joins the chain in that cycle. The hold state of
  // an empty chain always turns DONE, and a chain that had a hold before owes no done.
  assign hold_direct = hold_hit & chain_empty & ~ch_hold_ack_reg;
  wire done_now = co_hold_valid && !(|(hold_hit & ~hold_direct));

  assign done_load = !done_now && (|ch_done_req_reg);
  assign done_pick_onehot = ch_done_req_reg & (~ch_done_req_reg + ONE_CHAIN);
  assign tmo_any = |tmo_hit;
  assign tmo_chain = encode(tmo_hit & (~tmo_hit + ONE_CHAIN));

  // END AND DONE FIELDS
  reg [SET_W-1:0] end_pick_set;
  reg [WAY_W-1:0] end_pick_way;
  reg             end_keeps_way;
  reg [SET_W-1:0] done_pick_set;
  reg [WAY_W-1:0] done_pick_way;

  always @(*) begin : end_done_fields
    integer c;
    end_pick_set  = {SET_W{1'b0}};
    end_pick_way  = {WAY_W{1'b0}};
    end_keeps_way = 1'b0;
    done_pick_set = {SET_W{1'b0}};
    done_pick_way = {WAY_W{1'b0}};
    for (c = 0; c < N; c = c + 1) begin
      end_pick_set = end_pick_set | ({SET_W{end_pick_onehot[c]}} & ch_set_reg[c*SET_W+:SET_W]);
      end_pick_way = end_pick_way | ({WAY_W{end_pick_onehot[c]}} & ch_way_reg[c*WAY_W+:WAY_W]);
      end_keeps_way = end_keeps_way | (end_pick_onehot[c] & ch_has_way_reg[c] & ch_has_way_next[c]);
      done_pick_set = done_pick_set | ({SET_W{done_pick_onehot[c]}} & ch_set_reg[c*SET_W+:SET_W]);
      done_pick_way = done_pick_way | ({WAY_W{done_pick_onehot[c]}} & ch_way_reg[c*WAY_W+:WAY_W]);
    end
  end

  // OUTPUT REGISTERS
  reg             end_valid_reg;
  reg [SET_W-1:0] end_set_reg;
  reg [WAY_W-1:0] end_way_reg;
  reg             done_valid_reg;
  reg [SET_W-1:0] done_set_reg;
  reg [WAY_W-1:0] done_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      end_valid_reg  <= 1'b0;
      done_valid_reg <= 1'b0;
      end_last_reg   <= {ENTRY_W{1'b0}};
    end else begin
      // no chain end for a way that a yield read-out took from the chain this cycle
      end_valid_reg  <= end_keeps_way;
      done_valid_reg <= done_now || done_load;
      if (end_any) begin
        end_last_reg <= encode(end_pick_onehot);
      end
    end
  end

  always @(posedge clk) begin
    end_set_reg <= end_pick_set;
    end_way_reg <= end_pick_way;
    if (done_now) begin
      done_set_reg <= co_hold_set;
      done_way_reg <= co_hold_way;
    end else begin
      done_set_reg <= done_pick_set;
      done_way_reg <= done_pick_way;
    end
  end

  assign tr_chain_end_valid = end_valid_reg;
  assign tr_chain_end_set   = end_set_reg;
  assign tr_chain_end_way   = end_way_reg;
  assign tr_hold_done_valid = done_valid_reg;
  assign tr_hold_done_set   = done_set_reg;
  assign tr_hold_done_way   = done_way_reg;

endmodule
