// Update records of the tag stage, registered in the cycle their update is produced.
`include "rfa_widths.vh"

module rfa_cache_update #(
    parameter integer NUM_SET = `RFA_NUM_SET,
    parameter integer NUM_WAY = `RFA_NUM_WAY,
    parameter integer SET_W = $clog2(NUM_SET),
    parameter integer WAY_W = $clog2(NUM_WAY),
    parameter integer INDEX_W = SET_W + WAY_W,
    parameter integer STATE_W = 3,  // way state encoding
    parameter integer READ_KIND_W = 2
) (
    input wire clk,
    input wire rst_n,

    // UPDATES OF THIS CYCLE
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

    // RECORDS, APPLIED IN THE NEXT CYCLE
    output reg [        `RFA_TAG_UPD_NUM-1:0] upd_valid,
    output reg [`RFA_TAG_UPD_NUM*INDEX_W-1:0] upd_index,
    output reg [     `RFA_TAG_UPD_DATA_W-1:0] upd_data
);

  `include "rfa_cache_way.vh"

  // READ-OUT KINDS
  localparam [READ_KIND_W-1:0] RK_VICTIM = 2'd0;
  localparam [READ_KIND_W-1:0] RK_YIELD = 2'd2;

  // STALE CHAIN END
  // The old chain of a yielded way hears of the read-out only through the LOST event one
  // cycle later, and its chain end can arrive in that cycle. It is dropped.
  wire read_yield = (rdo_read_kind == RK_YIELD);
  reg yield_read_reg;
  reg [INDEX_W-1:0] yield_read_index_reg;
  wire               chain_end_stale = yield_read_reg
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

  // RECORDS
  // A victim read-out leaves the way PEND for its new line, so it makes no record.
  always @(posedge clk) begin
    if (!rst_n) begin
      upd_valid <= {NUM_UPD{1'b0}};
    end else begin
      upd_valid <= {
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
    end
  end

  always @(posedge clk) begin
    upd_index <= {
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
    upd_data <= {read_yield, scrub_poison, write1_poison, write_poison, write_dirty};
  end

endmodule
