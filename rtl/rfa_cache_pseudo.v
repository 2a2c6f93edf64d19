// Pseudo-operation pipeline of the atomic line cache: fills, read-outs and scrub.
`include "rfa_widths.vh"

module rfa_cache_pseudo #(
    parameter integer INDEX_W = `RFA_SET_W + `RFA_WAY_W,
    parameter integer NUM_WAYS_ALL = `RFA_NUM_SET * `RFA_NUM_WAY,
    parameter integer PSEUDO_KIND_W = 2,
    parameter integer READ_KIND_W = 2
) (
    input wire clk,
    input wire rst_n,

    // CHOICE OF THIS CYCLE
    input wire [          PSEUDO_KIND_W-1:0] sel_kind,
    input wire [                INDEX_W-1:0] fill_index,
    input wire [                INDEX_W-1:0] rdo_index,
    input wire [                INDEX_W-1:0] scrub_ptr,
    input wire [                INDEX_W-1:0] vic_index,
    input wire                               co_fill_beat,
    input wire [            `RFA_BEAT_W-1:0] co_fill_data,
    input wire [`RFA_BEAT_W/`RFA_GRAN_W-1:0] co_fill_poison,
    input wire [                `RFA_MB_W:0] co_rdo_dest,
    input wire                               co_rdo_lose,
    input wire                               tr_rdo_wait,

    // WAY STATE
    input wire [NUM_WAYS_ALL-1:0] way_yield,
    input wire [NUM_WAYS_ALL-1:0] way_dirty,
    input wire [NUM_WAYS_ALL-1:0] way_victim_dirty,

    // CORRECTED ROWS (S7)
    input wire [`RFA_NUM_BANK*`RFA_ROW_DATA_W-1:0] q7_rows,
    input wire [                `RFA_NUM_BANK-1:0] q7_poison,
    input wire [                `RFA_NUM_BANK-1:0] q7_wmask,
    input wire                                     q7_read_ue,

    // STAGES SEEN BY THE BANKS AND THE ISSUE STAGE
    output wire [PSEUDO_KIND_W-1:0] q5_kind,
    output wire [INDEX_W-1:0] q5_index,
    output wire q5_beat,
    output wire [`RFA_BEAT_W-1:0] q5_data,
    output wire [`RFA_BEAT_W/`RFA_GRAN_W-1:0] q5_poison,
    output wire [INDEX_W-1:0] q7_index,
    output wire [PSEUDO_KIND_W-1:0] q8_kind,
    output wire [INDEX_W-1:0] q8_index,
    output wire [`RFA_NUM_BANK*`RFA_ROW_DATA_W-1:0] q8_rows,
    output wire [`RFA_NUM_BANK-1:0] q8_wmask,
    output wire rdo_way_pseudo,  // a pseudo-operation on the way is in flight
    output wire scrub_way_pseudo,
    output wire vic_way_pseudo,

    // TAG UPDATES
    output wire                   rdo_accept_valid,
    output wire [    INDEX_W-1:0] rdo_accept_index,
    output wire                   rdo_read_valid,
    output wire [    INDEX_W-1:0] rdo_read_index,
    output wire [READ_KIND_W-1:0] rdo_read_kind,
    output wire                   fill_done_valid,
    output wire [    INDEX_W-1:0] fill_done_index,
    output wire                   scrub_pin_set,
    output wire [    INDEX_W-1:0] scrub_pin_set_index,
    output wire                   scrub_pin_clear,
    output wire [    INDEX_W-1:0] scrub_pin_clear_index,
    output wire                   scrub_poison,

    // READ-OUTS
    output reg                         ca_rdo_data_valid,
    output reg [          `RFA_MB_W:0] ca_rdo_dest,
    output reg [8*`RFA_LINE_BYTES-1:0] ca_rdo_data,
    output reg [    `RFA_NUM_BANK-1:0] ca_rdo_poison,
    output reg                         ca_rdo_dirty
);

  `include "rfa_defs.vh"

  // SIZES
  localparam integer NUM_BANK = RFA_NUM_BANK;
  localparam integer GRAN_W = RFA_GRAN_W;
  localparam integer ROW_DATA_W = RFA_ROW_DATA_W;  // {poison, data}
  localparam integer BEAT_BANKS = RFA_BEAT_W / RFA_GRAN_W;

  // READ-OUT KINDS
  localparam [READ_KIND_W-1:0] RK_VICTIM = 2'd0;
  localparam [READ_KIND_W-1:0] RK_SNOOP = 2'd1;
  localparam [READ_KIND_W-1:0] RK_YIELD = 2'd2;

  // PSEUDO-OPERATIONS
  localparam [PSEUDO_KIND_W-1:0] PS_NONE = 2'd0;
  localparam [PSEUDO_KIND_W-1:0] PS_FILL = 2'd1;
  localparam [PSEUDO_KIND_W-1:0] PS_RDO = 2'd2;
  localparam [PSEUDO_KIND_W-1:0] PS_SCRUB = 2'd3;

  localparam [NUM_BANK-1:0] NO_BANK = {NUM_BANK{1'b0}};

  integer                           out_bank;

  // STAGE REGISTERS
  reg     [      PSEUDO_KIND_W-1:0] q3_kind_reg;
  reg     [            INDEX_W-1:0] q3_index_reg;
  reg                               q3_beat_reg;
  reg     [         RFA_BEAT_W-1:0] q3_data_reg;
  reg     [         BEAT_BANKS-1:0] q3_poison_reg;
  reg     [             RFA_MB_W:0] q3_dest_reg;
  reg     [        READ_KIND_W-1:0] q3_rkind_reg;

  reg     [      PSEUDO_KIND_W-1:0] q4_kind_reg;
  reg     [            INDEX_W-1:0] q4_index_reg;
  reg                               q4_beat_reg;
  reg     [         RFA_BEAT_W-1:0] q4_data_reg;
  reg     [         BEAT_BANKS-1:0] q4_poison_reg;
  reg     [             RFA_MB_W:0] q4_dest_reg;
  reg     [        READ_KIND_W-1:0] q4_rkind_reg;

  reg     [      PSEUDO_KIND_W-1:0] q5_kind_reg;
  reg     [            INDEX_W-1:0] q5_index_reg;
  reg                               q5_beat_reg;
  reg     [         RFA_BEAT_W-1:0] q5_data_reg;
  reg     [         BEAT_BANKS-1:0] q5_poison_reg;
  reg     [             RFA_MB_W:0] q5_dest_reg;
  reg     [        READ_KIND_W-1:0] q5_rkind_reg;

  reg     [      PSEUDO_KIND_W-1:0] q6_kind_reg;
  reg     [            INDEX_W-1:0] q6_index_reg;
  reg     [             RFA_MB_W:0] q6_dest_reg;
  reg                               q6_dirty_reg;
  reg     [      PSEUDO_KIND_W-1:0] q7_kind_reg;
  reg     [            INDEX_W-1:0] q7_index_reg;
  reg     [             RFA_MB_W:0] q7_dest_reg;
  reg                               q7_dirty_reg;
  reg     [      PSEUDO_KIND_W-1:0] q8_kind_reg;
  reg     [            INDEX_W-1:0] q8_index_reg;
  reg     [NUM_BANK*ROW_DATA_W-1:0] q8_rows_reg;  // {poison, data} per bank
  reg     [           NUM_BANK-1:0] q8_wmask_reg;

  // IN-FLIGHT CHECK
  function automatic pseudo_on_way;
    input [INDEX_W-1:0] index;
    begin
      pseudo_on_way = ((q3_kind_reg != PS_NONE) && (q3_index_reg == index))
                      || ((q4_kind_reg != PS_NONE) && (q4_index_reg == index))
                      || ((q5_kind_reg != PS_NONE) && (q5_index_reg == index))
                      || ((q6_kind_reg != PS_NONE) && (q6_index_reg == index))
                      || ((q7_kind_reg != PS_NONE) && (q7_index_reg == index))
                      || ((q8_kind_reg != PS_NONE) && (q8_index_reg == index));
    end
  endfunction

  assign rdo_way_pseudo   = pseudo_on_way(rdo_index);
  assign scrub_way_pseudo = pseudo_on_way(scrub_ptr);
  assign vic_way_pseudo   = pseudo_on_way(vic_index);

  // PIPELINE REGISTERS
  wire [READ_KIND_W-1:0] rdo_kind_now = !co_rdo_lose ? RK_VICTIM : (way_yield[rdo_index] ? RK_YIELD : RK_SNOOP);

  always @(posedge clk) begin
    if (!rst_n) begin
      q3_kind_reg <= PS_NONE;
      q4_kind_reg <= PS_NONE;
      q5_kind_reg <= PS_NONE;
      q6_kind_reg <= PS_NONE;
      q7_kind_reg <= PS_NONE;
      q8_kind_reg <= PS_NONE;
    end else begin
      q3_kind_reg <= sel_kind;
      q4_kind_reg <= q3_kind_reg;
      q5_kind_reg <= q4_kind_reg;
      q6_kind_reg <= (q5_kind_reg == PS_FILL) ? PS_NONE : q5_kind_reg;
      q7_kind_reg <= q6_kind_reg;
      q8_kind_reg <= q7_kind_reg;
    end
  end

  always @(posedge clk) begin
    case (sel_kind)
      PS_FILL: q3_index_reg <= fill_index;
      PS_RDO:  q3_index_reg <= rdo_index;
      default: q3_index_reg <= scrub_ptr;
    endcase
    q3_beat_reg <= co_fill_beat;
    q3_data_reg <= co_fill_data;
    q3_poison_reg <= co_fill_poison;
    q3_dest_reg <= co_rdo_dest;
    q3_rkind_reg <= rdo_kind_now;
    q4_index_reg <= q3_index_reg;
    q4_beat_reg <= q3_beat_reg;
    q4_data_reg <= q3_data_reg;
    q4_poison_reg <= q3_poison_reg;
    q4_dest_reg <= q3_dest_reg;
    // A snoop read-out frees its way as a yield does while a chain of its set waits for a
    // way, instead of keeping it REACQ. Lines snooped after every grant never leave a way
    // VALID in a quiet set, so no pressure yield could ever reach them.
    q4_rkind_reg <= ((q3_rkind_reg == RK_SNOOP) && tr_rdo_wait) ? RK_YIELD : q3_rkind_reg;
    q5_index_reg <= q4_index_reg;
    q5_beat_reg <= q4_beat_reg;
    q5_data_reg <= q4_data_reg;
    q5_poison_reg <= q4_poison_reg;
    q5_dest_reg <= q4_dest_reg;
    q5_rkind_reg <= q4_rkind_reg;
    q6_index_reg <= q5_index_reg;
    q6_dest_reg <= q5_dest_reg;
    q6_dirty_reg  <= (q5_rkind_reg == RK_VICTIM) ? way_victim_dirty[q5_index_reg]
                                                  : way_dirty[q5_index_reg];
    q7_index_reg <= q6_index_reg;
    q7_dest_reg <= q6_dest_reg;
    q7_dirty_reg <= q6_dirty_reg;
    q8_index_reg <= q7_index_reg;
  end

  // Tag updates from the pseudo pipeline
  assign rdo_accept_valid = (sel_kind == PS_RDO);
  assign rdo_accept_index = rdo_index;
  assign rdo_read_valid = (q5_kind_reg == PS_RDO);
  assign rdo_read_index = q5_index_reg;
  assign rdo_read_kind = q5_rkind_reg;
  assign fill_done_valid = (q5_kind_reg == PS_FILL) && q5_beat_reg;
  assign fill_done_index = q5_index_reg;
  assign scrub_pin_set = (sel_kind == PS_SCRUB);
  assign scrub_pin_set_index = scrub_ptr;
  assign scrub_pin_clear = (q8_kind_reg == PS_SCRUB);
  assign scrub_pin_clear_index = q8_index_reg;

  // S8 READ-OUT AND SCRUB REWRITE
  // Scrub rewrites in S8 of its own pick. An atomic picked later on the line writes in S10
  // of a later pick, so the corrected old row can never land on top of a newer value.
  always @(posedge clk) begin
    if (!rst_n) begin
      ca_rdo_data_valid <= 1'b0;
    end else begin
      ca_rdo_data_valid <= (q7_kind_reg == PS_RDO);
    end
  end

  always @(posedge clk) begin
    ca_rdo_dest   <= q7_dest_reg;
    ca_rdo_dirty  <= q7_dirty_reg;
    ca_rdo_poison <= q7_poison;
    for (out_bank = 0; out_bank < RFA_NUM_BANK; out_bank = out_bank + 1) begin
      ca_rdo_data[out_bank*GRAN_W+:GRAN_W] <= q7_rows[out_bank*ROW_DATA_W+:GRAN_W];
    end
    q8_rows_reg  <= q7_rows;
    q8_wmask_reg <= (q7_kind_reg == PS_SCRUB) ? q7_wmask : NO_BANK;
  end

  reg q8_scrub_ue_reg;
  always @(posedge clk) begin
    q8_scrub_ue_reg <= (q7_kind_reg == PS_SCRUB) && q7_read_ue;
  end
  assign scrub_poison = q8_scrub_ue_reg;

  // STAGES SEEN OUTSIDE
  assign q5_kind = q5_kind_reg;
  assign q5_index = q5_index_reg;
  assign q5_beat = q5_beat_reg;
  assign q5_data = q5_data_reg;
  assign q5_poison = q5_poison_reg;
  assign q7_index = q7_index_reg;
  assign q8_kind = q8_kind_reg;
  assign q8_index = q8_index_reg;
  assign q8_rows = q8_rows_reg;
  assign q8_wmask = q8_wmask_reg;

endmodule
