// Pipeline updates of one cycle applied to every way of the tag stage, ahead of its decisions.
`include "rfa_widths.vh"

module rfa_cache_view #(
    parameter integer NUM_SET = `RFA_NUM_SET,
    parameter integer NUM_WAY = `RFA_NUM_WAY,
    parameter integer SET_W = $clog2(NUM_SET),
    parameter integer WAY_W = $clog2(NUM_WAY),
    parameter integer INDEX_W = SET_W + WAY_W,
    parameter integer NUM_WAYS_ALL = NUM_SET * NUM_WAY,
    parameter integer STATE_W = 3,  // way state encoding
    parameter integer READ_KIND_W = 2
) (
    input wire clk,
    input wire rst_n,

    // REGISTERED WAY STATE
    input wire [NUM_WAYS_ALL*STATE_W-1:0] way_state,
    input wire [        NUM_WAYS_ALL-1:0] way_chain_pin,
    input wire [        NUM_WAYS_ALL-1:0] way_fill_pin,
    input wire [        NUM_WAYS_ALL-1:0] way_scrub_pin,
    input wire [        NUM_WAYS_ALL-1:0] way_dirty,
    input wire [        NUM_WAYS_ALL-1:0] way_victim_dirty,
    input wire [        NUM_WAYS_ALL-1:0] way_rdo_due,
    input wire [        NUM_WAYS_ALL-1:0] way_poison,
    input wire [        NUM_WAYS_ALL-1:0] way_yield,
    input wire [        NUM_WAYS_ALL-1:0] way_snp_wait,

    // UPDATES
    input wire tr_chain_end_valid,
    input wire [SET_W-1:0] tr_chain_end_set,
    input wire [WAY_W-1:0] tr_chain_end_way,
    input wire fill_done_valid,
    input wire [INDEX_W-1:0] fill_done_index,
    input wire rdo_accept_valid,
    input wire [INDEX_W-1:0] rdo_accept_index,
    input wire rdo_read_valid,
    input wire [INDEX_W-1:0] rdo_read_index,
    input wire [READ_KIND_W-1:0] rdo_read_kind,
    input wire write_valid,
    input wire [INDEX_W-1:0] write_index,
    input wire write_poison,
    input wire write_dirty,
    input wire write1_valid,  // second granule of a CAS128
    input wire [INDEX_W-1:0] write1_index,
    input wire write1_poison,
    input wire scrub_pin_set,
    input wire [INDEX_W-1:0] scrub_pin_set_index,
    input wire scrub_pin_clear,
    input wire [INDEX_W-1:0] scrub_pin_clear_index,
    input wire scrub_poison,
    input wire yield_fire,
    input wire [INDEX_W-1:0] yield_index,

    // CYCLE VIEW
    output reg [NUM_WAYS_ALL*STATE_W-1:0] view_state,
    output reg [        NUM_WAYS_ALL-1:0] view_chain_pin,
    output reg [        NUM_WAYS_ALL-1:0] view_fill_pin,
    output reg [        NUM_WAYS_ALL-1:0] view_scrub_pin,
    output reg [        NUM_WAYS_ALL-1:0] view_dirty,
    output reg [        NUM_WAYS_ALL-1:0] view_victim_dirty,
    output reg [        NUM_WAYS_ALL-1:0] view_rdo_due,
    output reg [        NUM_WAYS_ALL-1:0] view_poison,
    output reg [        NUM_WAYS_ALL-1:0] view_yield,
    output reg [        NUM_WAYS_ALL-1:0] view_snp_wait
);

  // WAY STATES
  localparam [STATE_W-1:0] WS_INV = 3'd0;
  localparam [STATE_W-1:0] WS_PEND = 3'd1;
  localparam [STATE_W-1:0] WS_VALID = 3'd2;
  localparam [STATE_W-1:0] WS_HELD = 3'd3;
  localparam [STATE_W-1:0] WS_SNOOPED = 3'd4;
  localparam [STATE_W-1:0] WS_REACQ = 3'd5;

  // READ-OUT KINDS
  localparam [READ_KIND_W-1:0] RK_VICTIM = 2'd0;
  localparam [READ_KIND_W-1:0] RK_YIELD = 2'd2;

  // WAY RECORD
  localparam integer REC_STATE = 0;
  localparam integer REC_CHAIN = REC_STATE + STATE_W;
  localparam integer REC_FILL = REC_CHAIN + 1;
  localparam integer REC_SCRUB = REC_FILL + 1;
  localparam integer REC_DIRTY = REC_SCRUB + 1;
  localparam integer REC_VICTIM_DIRTY = REC_DIRTY + 1;
  localparam integer REC_RDO_DUE = REC_VICTIM_DIRTY + 1;
  localparam integer REC_POISON = REC_RDO_DUE + 1;
  localparam integer REC_YIELD = REC_POISON + 1;
  localparam integer REC_SNP_WAIT = REC_YIELD + 1;
  localparam integer REC_W = REC_SNP_WAIT + 1;

  // UPDATE PORTS, IN PRIORITY ORDER
  localparam integer PORT_CHAIN_END = 0;
  localparam integer PORT_WRITE = 1;
  localparam integer PORT_WRITE1 = 2;
  localparam integer PORT_SCRUB_SET = 3;
  localparam integer PORT_SCRUB_CLEAR = 4;
  localparam integer PORT_RDO_ACCEPT = 5;
  localparam integer PORT_RDO_READ = 6;
  localparam integer PORT_YIELD = 7;
  localparam integer PORT_FILL = 8;
  localparam integer NUM_PORT = 9;


  // Update ports that name this way
  function automatic [NUM_PORT-1:0] port_hits;
    input [NUM_PORT-1:0] valid;
    input [NUM_PORT*INDEX_W-1:0] indices;
    input [INDEX_W-1:0] way_index;
    integer port;
    begin
      for (port = 0; port < NUM_PORT; port = port + 1) begin
        port_hits[port] = valid[port] && (indices[port*INDEX_W+:INDEX_W] == way_index);
      end
    end
  endfunction

  // Updates from the pipeline, applied in port order
  function automatic [REC_W-1:0] background_next;
    input [REC_W-1:0] current;
    input [NUM_PORT-1:0] hits;
    input new_dirty;
    input new_poison;
    input new_poison1;
    input scrub_ue;
    input yield_kind;
    begin
      background_next = current;
      if (hits[PORT_CHAIN_END]) begin
        background_next[REC_CHAIN] = 1'b0;
      end
      // Only an atomic write with status OK makes the line dirty. A corrected rewrite or a
      // poison mark leaves the home node's copy the newest one.
      if (hits[PORT_WRITE]) begin
        background_next[REC_DIRTY]  = background_next[REC_DIRTY] || new_dirty;
        background_next[REC_POISON] = background_next[REC_POISON] || new_poison;
      end
      if (hits[PORT_WRITE1]) begin
        background_next[REC_DIRTY]  = background_next[REC_DIRTY] || new_dirty;
        background_next[REC_POISON] = background_next[REC_POISON] || new_poison1;
      end
      if (hits[PORT_SCRUB_SET]) begin
        background_next[REC_SCRUB] = 1'b1;
      end
      if (hits[PORT_SCRUB_CLEAR]) begin
        background_next[REC_SCRUB] = 1'b0;
        if (scrub_ue) begin
          background_next[REC_POISON] = 1'b1;
        end
      end
      if (hits[PORT_RDO_ACCEPT]) begin
        if (current[REC_STATE+:STATE_W] == WS_PEND) begin
          background_next[REC_RDO_DUE] = 1'b0;
        end else begin
          background_next[REC_STATE+:STATE_W] = WS_SNOOPED;
        end
      end
      if (hits[PORT_RDO_READ]) begin
        if (yield_kind) begin
          background_next[REC_STATE+:STATE_W] = WS_INV;
          background_next[REC_CHAIN] = 1'b0;
        end else begin
          background_next[REC_STATE+:STATE_W] = background_next[REC_CHAIN] ? WS_REACQ : WS_INV;
        end
        background_next[REC_DIRTY] = 1'b0;
        background_next[REC_YIELD] = 1'b0;
      end

      // A VALID way goes under the hold once rfa_coh takes the yield
      if (hits[PORT_YIELD]) begin
        background_next[REC_STATE+:STATE_W] = WS_HELD;
        background_next[REC_YIELD] = 1'b1;
      end

      // A snoop that matched the acquire keeps the filled line HELD, so that the way
      // cannot be picked as a victim after the hold budget runs out and before the read-out.
      if (hits[PORT_FILL]) begin
        background_next[REC_STATE+:STATE_W] = current[REC_SNP_WAIT] ? WS_HELD : WS_VALID;
        background_next[REC_FILL] = 1'b0;
        background_next[REC_SNP_WAIT] = 1'b0;
      end
    end
  endfunction

  // STALE CHAIN END
  // The old chain of a yielded way hears of the read-out only through the LOST event one
  // cycle later, and its chain end can arrive in that cycle. A miss may hold the way again
  // by then, so that chain end is dropped.
  wire read_yield = (rdo_read_kind == RK_YIELD);
  reg yield_read_reg;
  reg [INDEX_W-1:0] yield_read_index_reg;
  wire chain_end_stale = yield_read_reg
                         && ({tr_chain_end_set, tr_chain_end_way} == yield_read_index_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      yield_read_reg <= 1'b0;
    end else begin
      yield_read_reg <= rdo_read_valid && read_yield;
    end
  end

  always @(posedge clk) begin
    yield_read_index_reg <= rdo_read_index;
  end

  // UPDATE PORTS
  wire [NUM_PORT-1:0] port_valid = {
    fill_done_valid,
    yield_fire,
    rdo_read_valid && (rdo_read_kind != RK_VICTIM),
    rdo_accept_valid,
    scrub_pin_clear,
    scrub_pin_set,
    write1_valid,
    write_valid,
    tr_chain_end_valid && !chain_end_stale
  };
  wire [NUM_PORT*INDEX_W-1:0] port_index = {
    fill_done_index,
    yield_index,
    rdo_read_index,
    rdo_accept_index,
    scrub_pin_clear_index,
    scrub_pin_set_index,
    write1_index,
    write_index,
    tr_chain_end_set,
    tr_chain_end_way
  };

  // CYCLE VIEW
  reg [REC_W-1:0] way_rec;
  integer e;

  always @(*) begin
    for (e = 0; e < NUM_WAYS_ALL; e = e + 1) begin
      way_rec = background_next(
        {
          way_snp_wait[e],
          way_yield[e],
          way_poison[e],
          way_rdo_due[e],
          way_victim_dirty[e],
          way_dirty[e],
          way_scrub_pin[e],
          way_fill_pin[e],
          way_chain_pin[e],
          way_state[e*STATE_W+:STATE_W]
        },
        port_hits(
          port_valid, port_index, e[INDEX_W-1:0]
        ),
        write_dirty,
        write_poison,
        write1_poison,
        scrub_poison,
        read_yield
      );
      view_state[e*STATE_W+:STATE_W] = way_rec[REC_STATE+:STATE_W];
      view_chain_pin[e] = way_rec[REC_CHAIN];
      view_fill_pin[e] = way_rec[REC_FILL];
      view_scrub_pin[e] = way_rec[REC_SCRUB];
      view_dirty[e] = way_rec[REC_DIRTY];
      view_victim_dirty[e] = way_rec[REC_VICTIM_DIRTY];
      view_rdo_due[e] = way_rec[REC_RDO_DUE];
      view_poison[e] = way_rec[REC_POISON];
      view_yield[e] = way_rec[REC_YIELD];
      view_snp_wait[e] = way_rec[REC_SNP_WAIT];
    end
  end

endmodule
