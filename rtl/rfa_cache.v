// Atomic line cache: tag stage, eight-bank data array and the shared access pipeline.
`include "rfa_widths.vh"

module rfa_cache #(
    parameter integer STATE_W = 3,  // way state encoding
    parameter integer SNOOP_KIND_W = 3,
    parameter integer INDEX_W = `RFA_SET_W + `RFA_WAY_W,
    parameter integer GRAN_ID_W = INDEX_W + `RFA_BANK_W,  // {set, way, bank}
    parameter integer OFFSET_W = $clog2(`RFA_LINE_BYTES),
    parameter integer VALUE_OFFSET_W = $clog2(`RFA_VALUE_W / 8),
    parameter integer PASS_TAG_W = 40,  // carried through the ALU unchanged
    parameter integer SCRUB_INTERVAL_W = 16
) (
    input wire clk,
    input wire rst_n,

    // REQUEST LOOKUP (I1)
    input  wire                   lk_valid,
    input  wire [`RFA_LINE_W-1:0] lk_line,
    input  wire                   lk_alloc,
    output wire                   ca_lk_hit,
    output wire [ `RFA_SET_W-1:0] ca_lk_set,
    output wire [ `RFA_WAY_W-1:0] ca_lk_way,
    output wire [    STATE_W-1:0] ca_lk_state,
    input  wire                   tr_chain_end_valid,
    input  wire [ `RFA_SET_W-1:0] tr_chain_end_set,
    input  wire [ `RFA_WAY_W-1:0] tr_chain_end_way,

    // SNOOP MATCH
    input  wire                    co_snp_valid,
    input  wire [ `RFA_LINE_W-1:0] co_snp_line,
    output wire [SNOOP_KIND_W-1:0] ca_snp_kind,
    output wire [  `RFA_SET_W-1:0] ca_snp_set,
    output wire [  `RFA_WAY_W-1:0] ca_snp_way,

    // MISSES
    input  wire                    tr_miss_valid,
    input  wire [ `RFA_LINE_W-1:0] tr_miss_line,
    input  wire                    co_mb_ok,
    output wire                    ca_miss_ack,
    output wire [  `RFA_SET_W-1:0] ca_miss_set,
    output wire [  `RFA_WAY_W-1:0] ca_miss_way,
    output reg                     ca_mb_alloc,
    output reg  [  `RFA_SET_W-1:0] ca_mb_set,
    output reg  [  `RFA_WAY_W-1:0] ca_mb_way,
    output reg  [ `RFA_LINE_W-1:0] ca_mb_line,
    output reg                     ca_vic_valid,
    output reg  [ `RFA_LINE_W-1:0] ca_vic_line,
    output wire [`RFA_NUM_SET-1:0] ca_set_usable,

    // SET PRESSURE AND QUARANTINE
    input  wire                                 tr_press_valid,
    input  wire [               `RFA_SET_W-1:0] tr_press_set,
    input  wire [               `RFA_WAY_W-1:0] tr_press_way,
    input  wire                                 tr_rdo_wait,
    output wire                                 ca_yld_valid,
    output wire [               `RFA_SET_W-1:0] ca_yld_set,
    output wire [               `RFA_WAY_W-1:0] ca_yld_way,
    output wire [              `RFA_LINE_W-1:0] ca_yld_line,
    input  wire                                 co_yld_ready,
    input  wire [`RFA_NUM_SET*`RFA_NUM_WAY-1:0] er_quarantine,
    output wire                                 ca_qrt_valid,
    output wire [               `RFA_SET_W-1:0] ca_qrt_set,
    output wire [               `RFA_WAY_W-1:0] ca_qrt_way,

    // HOLD ARM
    output wire [             1:0] ca_hold_valid,  // [0] snoop match, [1] yield taken
    output wire [2*`RFA_SET_W-1:0] ca_hold_set,
    output wire [2*`RFA_WAY_W-1:0] ca_hold_way,

    // ISSUE LIMITS (S3)
    output wire [`RFA_NUM_BANK-1:0] ca_rd_ok,
    output wire [`RFA_NUM_BANK-1:0] ca_wr_ok_int,
    output wire [`RFA_NUM_BANK-1:0] ca_wr_ok_fp,
    output wire                     ca_cmp_ok_int,
    output wire                     ca_cmp_ok_fp,

    // BANK CLAIM OF THE OLDEST READY HEAD (S3)
    input wire                     tr_claim_valid,
    input wire [`RFA_NUM_BANK-1:0] tr_claim_mask,
    input wire                     tr_claim_fp,

    // ISSUE REGISTER (S4)
    input wire is_valid,
    input wire [`RFA_TRK_W-1:0] is_entry,
    input wire [`RFA_SET_W-1:0] is_set,
    input wire [`RFA_WAY_W-1:0] is_way,
    input wire [`RFA_BANK_W-1:0] is_bank,
    input wire [1:0] is_skip_read,  // per granule of a CAS128
    input wire [`RFA_OPC_W-1:0] is_opc,
    input wire [`RFA_SIZE_W-1:0] is_size,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   OFFSET_W-1:0] is_offset,     // the bank bits arrive as is_bank, the checker compares them
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`RFA_RID_W-1:0] is_rid,
    input wire [`RFA_SEQ_W-1:0] is_seq,
    input wire [`RFA_POOL_W-1:0] is_pool,

    // OPERANDS (S7)
    /* verilator lint_off UNUSEDSIGNAL */
    input wire op_valid,  // aligned with S7 by the tracker, the checker compares them
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`RFA_OPND_W-1:0] op_opnd,
    input wire op_dbe,

    // ALU INPUT (S8)
    output wire                      ax_valid,
    output wire [    `RFA_OPC_W-1:0] ax_opc,
    output wire [   `RFA_SIZE_W-1:0] ax_size,
    output wire [VALUE_OFFSET_W-1:0] ax_offset,
    output wire [   2*GRAN_ID_W-1:0] ax_gran,
    output wire [ 2*`RFA_GRAN_W-1:0] ax_old_data,
    output wire [               1:0] ax_old_poison,
    output wire [   `RFA_OPND_W-1:0] ax_opnd,
    output wire                      ax_opnd_dbe,
    output wire [    PASS_TAG_W-1:0] ax_tag,

    // ALU RESULT (S10, S12)
    input wire                     xr_valid,
    input wire [  2*GRAN_ID_W-1:0] xr_gran,
    input wire [              1:0] xr_wr_en,
    input wire [2*`RFA_GRAN_W-1:0] xr_row,
    input wire [              1:0] xr_row_poison,
    input wire [`RFA_STATUS_W-1:0] xr_status,
    input wire [ `RFA_VALUE_W-1:0] xr_value,
    input wire [   PASS_TAG_W-1:0] xr_tag,

    // COMPLETION
    output wire                     cp_valid,
    output wire [   `RFA_TRK_W-1:0] cp_entry,
    output wire [   `RFA_RID_W-1:0] cp_rid,
    output wire [   `RFA_SEQ_W-1:0] cp_seq,
    output wire [  `RFA_POOL_W-1:0] cp_pool,
    output wire [`RFA_STATUS_W-1:0] cp_status,
    output wire [ `RFA_VALUE_W-1:0] cp_value,
    input  wire [     `RFA_TRK_W:0] rs_cq_free,

    // FILLS
    input  wire                               co_fill_valid,
    input  wire [             `RFA_SET_W-1:0] co_fill_set,
    input  wire [             `RFA_WAY_W-1:0] co_fill_way,
    input  wire                               co_fill_beat,
    input  wire [            `RFA_BEAT_W-1:0] co_fill_data,
    input  wire [`RFA_BEAT_W/`RFA_GRAN_W-1:0] co_fill_poison,
    output wire                               ca_fill_ready,

    // READ-OUTS
    input  wire                         co_rdo_valid,
    input  wire [       `RFA_SET_W-1:0] co_rdo_set,
    input  wire [       `RFA_WAY_W-1:0] co_rdo_way,
    input  wire [          `RFA_MB_W:0] co_rdo_dest,        // {snoop, slot}
    input  wire                         co_rdo_lose,
    output wire                         ca_rdo_ready,
    output wire                         ca_rdo_data_valid,
    output wire [          `RFA_MB_W:0] ca_rdo_dest,
    output wire [8*`RFA_LINE_BYTES-1:0] ca_rdo_data,
    output wire [    `RFA_NUM_BANK-1:0] ca_rdo_poison,
    output wire                         ca_rdo_dirty,

    // CACHE EVENTS
    output reg [2:0] ca_ev_valid,  // [0] FILL_DONE, [1] LOST, [2] WRITE
    output reg [3*`RFA_SET_W-1:0] ca_ev_set,
    output reg [3*`RFA_WAY_W-1:0] ca_ev_way,
    output reg ca_ev_lost_yield,  // with LOST: a yield read-out, the way left the chain
    output reg ca_mon_valid,
    output reg [`RFA_RID_W-1:0] ca_mon_rid,
    output reg [`RFA_SET_W-1:0] ca_mon_set,
    output reg [`RFA_WAY_W-1:0] ca_mon_way,

    // SRAM ERRORS
    output wire                        ca_ce,
    output wire                        ca_ue,
    output wire [       `RFA_BANK_W:0] ca_ce_count,
    output wire [       `RFA_BANK_W:0] ca_ue_count,
    output wire [       GRAN_ID_W-1:0] ca_err_row,      // {bank, set, way}
    output wire [`RFA_ROW_CHECK_W-1:0] ca_err_syndrome,

    // CONFIGURATION
    input wire                        cfg_scrub_en,
    input wire [SCRUB_INTERVAL_W-1:0] cfg_scrub_interval
);

  `include "rfa_defs.vh"

  // SIZES
  localparam integer NUM_BANK = RFA_NUM_BANK;
  localparam integer BANK_W = RFA_BANK_W;
  localparam integer WAY_W = RFA_WAY_W;
  localparam integer NUM_WAYS_ALL = RFA_NUM_SET * RFA_NUM_WAY;
  localparam integer GRAN_W = RFA_GRAN_W;
  localparam integer ROW_DATA_W = RFA_ROW_DATA_W;  // {poison, data}
  localparam integer ROW_W = RFA_ROW_W;  // {check, poison, data}
  localparam integer ROW_CHECK_W = RFA_ROW_CHECK_W;
  localparam integer BEAT_BANKS = RFA_BEAT_W / RFA_GRAN_W;
  localparam integer BEAT_BANK_W = BANK_W - 1;
  localparam integer LATE_FIRST = 8;
  localparam integer LATE_LAST = 12;
  localparam integer LATE_STAGES = LATE_LAST - LATE_FIRST + 1;

  // GRANULE ID FIELDS
  localparam integer GRAN_BANK_LSB = 0;
  localparam integer GRAN_INDEX_LSB = BANK_W;
  localparam integer GRAN_WAY_LSB = BANK_W;
  localparam integer GRAN_SET_LSB = BANK_W + WAY_W;
  localparam integer GRAN1_LSB = GRAN_ID_W;  // second granule of a CAS128

  // ATOMIC ID FIELDS
  localparam integer ID_ENTRY_LSB = 0;
  localparam integer ID_RID_LSB = ID_ENTRY_LSB + RFA_TRK_W;
  localparam integer ID_SEQ_LSB = ID_RID_LSB + RFA_RID_W;
  localparam integer ID_POOL_LSB = ID_SEQ_LSB + RFA_SEQ_W;
  localparam integer ID_MON = ID_POOL_LSB + RFA_POOL_W;
  localparam integer ID_W = ID_MON + 1;

  // EVENT CHANNELS
  localparam integer EV_FILL_DONE = 0;
  localparam integer EV_LOST = 1;
  localparam integer EV_WRITE = 2;

  // READ-OUT KINDS
  localparam integer READ_KIND_W = 2;
  localparam [READ_KIND_W-1:0] RK_YIELD = 2'd2;

  // PSEUDO-OPERATIONS
  localparam integer PSEUDO_KIND_W = 2;
  localparam [PSEUDO_KIND_W-1:0] PS_FILL = 2'd1;
  localparam [PSEUDO_KIND_W-1:0] PS_RDO = 2'd2;
  localparam [PSEUDO_KIND_W-1:0] PS_SCRUB = 2'd3;

  // AX_TAG FIELDS
  localparam integer TAG_SPARE_W = 5;
  localparam integer TAG_UE_LSB = TAG_SPARE_W;
  localparam integer TAG_CORR_LSB = TAG_UE_LSB + 2;
  localparam integer TAG_TWO = TAG_CORR_LSB + 2;
  localparam integer TAG_ID_LSB = TAG_TWO + 1;

  // BANK MASKS
  localparam [NUM_BANK-1:0] NO_BANK = {NUM_BANK{1'b0}};
  localparam [NUM_BANK-1:0] ALL_BANKS = {NUM_BANK{1'b1}};
  localparam [NUM_BANK-1:0] ONE_BANK = {{(NUM_BANK - 1) {1'b0}}, 1'b1};

  integer                            stage;
  integer                            port_bank;

  // TAG STAGE
  wire    [NUM_WAYS_ALL*STATE_W-1:0] way_state;
  wire    [        NUM_WAYS_ALL-1:0] way_pinned;
  wire    [        NUM_WAYS_ALL-1:0] way_rdo_due;
  wire    [        NUM_WAYS_ALL-1:0] way_dirty;
  wire    [        NUM_WAYS_ALL-1:0] way_victim_dirty;
  wire    [        NUM_WAYS_ALL-1:0] way_yield;

  wire                               fill_done_valid;
  wire    [             INDEX_W-1:0] fill_done_index;
  wire                               rdo_accept_valid;
  wire    [             INDEX_W-1:0] rdo_accept_index;
  wire                               rdo_read_valid;
  wire    [             INDEX_W-1:0] rdo_read_index;
  wire    [         READ_KIND_W-1:0] rdo_read_kind;
  wire                               write_valid;
  wire    [             INDEX_W-1:0] write_index;
  wire                               write_poison;
  wire                               write_dirty;
  wire                               write1_valid;
  wire    [             INDEX_W-1:0] write1_index;
  wire                               write1_poison;
  wire                               scrub_pin_set;
  wire    [             INDEX_W-1:0] scrub_pin_set_index;
  wire                               scrub_pin_clear;
  wire    [             INDEX_W-1:0] scrub_pin_clear_index;
  wire                               scrub_poison;
  wire                               vic_valid;
  wire    [          RFA_LINE_W-1:0] vic_line;

  rfa_cache_tags u_tags (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lk_valid             (lk_valid),
      .lk_line              (lk_line),
      .lk_alloc             (lk_alloc),
      .ca_lk_hit            (ca_lk_hit),
      .ca_lk_set            (ca_lk_set),
      .ca_lk_way            (ca_lk_way),
      .ca_lk_state          (ca_lk_state),
      .tr_chain_end_valid   (tr_chain_end_valid),
      .tr_chain_end_set     (tr_chain_end_set),
      .tr_chain_end_way     (tr_chain_end_way),
      .co_snp_valid         (co_snp_valid),
      .co_snp_line          (co_snp_line),
      .ca_snp_kind          (ca_snp_kind),
      .ca_snp_set           (ca_snp_set),
      .ca_snp_way           (ca_snp_way),
      .tr_miss_valid        (tr_miss_valid),
      .tr_miss_line         (tr_miss_line),
      .co_mb_ok             (co_mb_ok),
      .ca_miss_ack          (ca_miss_ack),
      .ca_miss_set          (ca_miss_set),
      .ca_miss_way          (ca_miss_way),
      .ca_vic_valid         (vic_valid),
      .ca_vic_line          (vic_line),
      .ca_set_usable        (ca_set_usable),
      .tr_press_valid       (tr_press_valid),
      .tr_press_set         (tr_press_set),
      .tr_press_way         (tr_press_way),
      .ca_yld_valid         (ca_yld_valid),
      .ca_yld_set           (ca_yld_set),
      .ca_yld_way           (ca_yld_way),
      .ca_yld_line          (ca_yld_line),
      .co_yld_ready         (co_yld_ready),
      .er_quarantine        (er_quarantine),
      .ca_qrt_valid         (ca_qrt_valid),
      .ca_qrt_set           (ca_qrt_set),
      .ca_qrt_way           (ca_qrt_way),
      .ca_hold_valid        (ca_hold_valid),
      .ca_hold_set          (ca_hold_set),
      .ca_hold_way          (ca_hold_way),
      .fill_done_valid      (fill_done_valid),
      .fill_done_index      (fill_done_index),
      .rdo_accept_valid     (rdo_accept_valid),
      .rdo_accept_index     (rdo_accept_index),
      .rdo_read_valid       (rdo_read_valid),
      .rdo_read_index       (rdo_read_index),
      .rdo_read_kind        (rdo_read_kind),
      .write_valid          (write_valid),
      .write_index          (write_index),
      .write_poison         (write_poison),
      .write_dirty          (write_dirty),
      .write1_valid         (write1_valid),
      .write1_index         (write1_index),
      .write1_poison        (write1_poison),
      .scrub_pin_set        (scrub_pin_set),
      .scrub_pin_set_index  (scrub_pin_set_index),
      .scrub_pin_clear      (scrub_pin_clear),
      .scrub_pin_clear_index(scrub_pin_clear_index),
      .scrub_poison         (scrub_poison),
      .way_state            (way_state),
      .way_pinned           (way_pinned),
      .way_rdo_due          (way_rdo_due),
      .way_dirty            (way_dirty),
      .way_victim_dirty     (way_victim_dirty),
      .way_yield            (way_yield)
  );

  // Miss buffer allocation, one cycle after the acknowledge
  always @(posedge clk) begin
    if (!rst_n) begin
      ca_mb_alloc <= 1'b0;
    end else begin
      ca_mb_alloc <= ca_miss_ack;
    end
  end

  always @(posedge clk) begin
    ca_mb_set    <= ca_miss_set;
    ca_mb_way    <= ca_miss_way;
    ca_mb_line   <= tr_miss_line;
    ca_vic_valid <= vic_valid;
    ca_vic_line  <= vic_line;
  end

  // ATOMIC PIPELINE REGISTERS (S5 TO S7)
  reg                         a5_valid_reg;
  reg  [         INDEX_W-1:0] a5_index_reg;
  reg  [          BANK_W-1:0] a5_bank_reg;
  reg                         a5_two_reg;
  reg  [                 1:0] a5_skip_reg;
  reg                         a5_fp_reg;
  reg  [       RFA_OPC_W-1:0] a5_opc_reg;
  reg  [      RFA_SIZE_W-1:0] a5_size_reg;
  reg  [  VALUE_OFFSET_W-1:0] a5_offset_reg;
  reg  [            ID_W-1:0] a5_id_reg;  // {mon_arm, pool, seq, rid, entry}

  reg                         a6_valid_reg;
  reg  [         INDEX_W-1:0] a6_index_reg;
  reg  [          BANK_W-1:0] a6_bank_reg;
  reg                         a6_two_reg;
  reg                         a6_fp_reg;
  reg  [       RFA_OPC_W-1:0] a6_opc_reg;
  reg  [      RFA_SIZE_W-1:0] a6_size_reg;
  reg  [  VALUE_OFFSET_W-1:0] a6_offset_reg;
  reg  [            ID_W-1:0] a6_id_reg;

  reg                         a7_valid_reg;
  reg  [         INDEX_W-1:0] a7_index_reg;
  reg  [          BANK_W-1:0] a7_bank_reg;
  reg                         a7_two_reg;
  reg                         a7_fp_reg;
  reg  [       RFA_OPC_W-1:0] a7_opc_reg;
  reg  [      RFA_SIZE_W-1:0] a7_size_reg;
  reg  [  VALUE_OFFSET_W-1:0] a7_offset_reg;
  reg  [            ID_W-1:0] a7_id_reg;

  // Way and granules of S8 to S12, for the read-out and scrub checks and the skip check
  reg  [LATE_LAST:LATE_FIRST] late_valid_reg;
  reg  [LATE_LAST:LATE_FIRST] late_fp_reg;
  reg  [LATE_LAST:LATE_FIRST] late_two_reg;
  reg  [         INDEX_W-1:0] late_index_reg                                 [LATE_FIRST:LATE_LAST];
  reg  [          BANK_W-1:0] late_bank_reg                                  [LATE_FIRST:LATE_LAST];

  wire                        is_two = (is_opc == RFA_OP_CAS128);
  wire                        is_fp = (is_opc == RFA_OP_FADD);
  wire [         INDEX_W-1:0] is_index = {is_set, is_way};

  always @(posedge clk) begin
    if (!rst_n) begin
      a5_valid_reg   <= 1'b0;
      a6_valid_reg   <= 1'b0;
      a7_valid_reg   <= 1'b0;
      late_valid_reg <= {LATE_STAGES{1'b0}};
    end else begin
      a5_valid_reg <= is_valid;
      a6_valid_reg <= a5_valid_reg;
      a7_valid_reg <= a6_valid_reg;
      late_valid_reg[8] <= a7_valid_reg;
      late_valid_reg[9] <= late_valid_reg[8];
      late_valid_reg[10] <= late_valid_reg[9];
      late_valid_reg[11] <= late_valid_reg[10] && late_fp_reg[10];
      late_valid_reg[12] <= late_valid_reg[11];
    end
  end

  always @(posedge clk) begin
    a5_index_reg      <= is_index;
    a5_bank_reg       <= is_bank;
    a5_two_reg        <= is_two;
    a5_skip_reg       <= is_skip_read;
    a5_fp_reg         <= is_fp;
    a5_opc_reg        <= is_opc;
    a5_size_reg       <= is_size;
    a5_offset_reg     <= is_offset[VALUE_OFFSET_W-1:0];
    a5_id_reg         <= {is_opc == RFA_OP_MON_ARM, is_pool, is_seq, is_rid, is_entry};
    a6_index_reg      <= a5_index_reg;
    a6_bank_reg       <= a5_bank_reg;
    a6_two_reg        <= a5_two_reg;
    a6_fp_reg         <= a5_fp_reg;
    a6_opc_reg        <= a5_opc_reg;
    a6_size_reg       <= a5_size_reg;
    a6_offset_reg     <= a5_offset_reg;
    a6_id_reg         <= a5_id_reg;
    a7_index_reg      <= a6_index_reg;
    a7_bank_reg       <= a6_bank_reg;
    a7_two_reg        <= a6_two_reg;
    a7_fp_reg         <= a6_fp_reg;
    a7_opc_reg        <= a6_opc_reg;
    a7_size_reg       <= a6_size_reg;
    a7_offset_reg     <= a6_offset_reg;
    a7_id_reg         <= a6_id_reg;
    late_fp_reg[8]    <= a7_fp_reg;
    late_two_reg[8]   <= a7_two_reg;
    late_index_reg[8] <= a7_index_reg;
    late_bank_reg[8]  <= a7_bank_reg;
    for (stage = LATE_FIRST + 1; stage <= LATE_LAST; stage = stage + 1) begin
      late_fp_reg[stage] <= late_fp_reg[stage-1];
      late_two_reg[stage] <= late_two_reg[stage-1];
      late_index_reg[stage] <= late_index_reg[stage-1];
      late_bank_reg[stage] <= late_bank_reg[stage-1];
    end
  end

  // Pseudo-operation chosen this cycle
  wire [      PSEUDO_KIND_W-1:0] sel_kind;

  // Pseudo-operation stages
  wire [      PSEUDO_KIND_W-1:0] q3_kind;
  wire                           q3_beat;
  wire [      PSEUDO_KIND_W-1:0] q5_kind;
  wire [            INDEX_W-1:0] q5_index;
  wire                           q5_beat;
  wire [         RFA_BEAT_W-1:0] q5_data;
  wire [         BEAT_BANKS-1:0] q5_poison;
  wire [            INDEX_W-1:0] q7_index;
  wire [      PSEUDO_KIND_W-1:0] q8_kind;
  wire [            INDEX_W-1:0] q8_index;
  wire [NUM_BANK*ROW_DATA_W-1:0] q8_rows;
  wire [           NUM_BANK-1:0] q8_wmask;
  wire [NUM_BANK*ROW_DATA_W-1:0] q7_rows;
  wire [           NUM_BANK-1:0] q7_poison;
  wire [           NUM_BANK-1:0] q7_wmask;
  wire                           rdo_way_pseudo;
  wire                           scrub_way_pseudo;
  wire                           q7_read_ue;

  // IN-FLIGHT CHECKS
  function automatic atomic_on_way;
    input [INDEX_W-1:0] index;
    integer s;
    begin
      atomic_on_way = (is_valid && (is_index == index))
                      || (a5_valid_reg && (a5_index_reg == index))
                      || (a6_valid_reg && (a6_index_reg == index))
                      || (a7_valid_reg && (a7_index_reg == index));
      for (s = LATE_FIRST; s <= LATE_LAST; s = s + 1) begin
        atomic_on_way = atomic_on_way || (late_valid_reg[s] && (late_index_reg[s] == index));
      end
    end
  endfunction

  // ISSUE SLOTS AND PSEUDO-OPERATION CHOICE
  wire [INDEX_W-1:0] fill_index = {co_fill_set, co_fill_way};
  wire [INDEX_W-1:0] rdo_index = {co_rdo_set, co_rdo_way};
  wire [INDEX_W-1:0] scrub_ptr;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RFA_TRK_W:0] inflight;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire rdo_way_busy = atomic_on_way(rdo_index) || rdo_way_pseudo;
  wire scrub_way_busy = atomic_on_way(scrub_ptr) || scrub_way_pseudo;

  rfa_cache_issue u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .is_valid          (is_valid),
      .is_bank           (is_bank),
      .is_skip_read      (is_skip_read),
      .is_two            (is_two),
      .is_fp             (is_fp),
      .q3_kind           (q3_kind),
      .q3_beat           (q3_beat),
      .xr_valid          (xr_valid),
      .rs_cq_free        (rs_cq_free),
      .tr_claim_valid    (tr_claim_valid),
      .tr_claim_mask     (tr_claim_mask),
      .tr_claim_fp       (tr_claim_fp),
      .co_fill_valid     (co_fill_valid),
      .fill_index        (fill_index),
      .co_fill_beat      (co_fill_beat),
      .co_rdo_valid      (co_rdo_valid),
      .rdo_index         (rdo_index),
      .rdo_way_busy      (rdo_way_busy),
      .scrub_way_busy    (scrub_way_busy),
      .way_state         (way_state),
      .way_pinned        (way_pinned),
      .way_rdo_due       (way_rdo_due),
      .way_yield         (way_yield),
      .er_quarantine     (er_quarantine),
      .cfg_scrub_en      (cfg_scrub_en),
      .cfg_scrub_interval(cfg_scrub_interval),
      .ca_rd_ok          (ca_rd_ok),
      .ca_wr_ok_int      (ca_wr_ok_int),
      .ca_wr_ok_fp       (ca_wr_ok_fp),
      .ca_cmp_ok_int     (ca_cmp_ok_int),
      .ca_cmp_ok_fp      (ca_cmp_ok_fp),
      .ca_fill_ready     (ca_fill_ready),
      .ca_rdo_ready      (ca_rdo_ready),
      .sel_kind          (sel_kind),
      .scrub_ptr         (scrub_ptr),
      .inflight          (inflight)
  );

  // PSEUDO-OPERATION PIPELINE (PICK TO S8)
  rfa_cache_pseudo #(
      .INDEX_W     (INDEX_W),
      .NUM_WAYS_ALL(NUM_WAYS_ALL)
  ) u_pseudo (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sel_kind             (sel_kind),
      .fill_index           (fill_index),
      .rdo_index            (rdo_index),
      .scrub_ptr            (scrub_ptr),
      .co_fill_beat         (co_fill_beat),
      .co_fill_data         (co_fill_data),
      .co_fill_poison       (co_fill_poison),
      .co_rdo_dest          (co_rdo_dest),
      .co_rdo_lose          (co_rdo_lose),
      .tr_rdo_wait          (tr_rdo_wait),
      .way_yield            (way_yield),
      .way_dirty            (way_dirty),
      .way_victim_dirty     (way_victim_dirty),
      .q7_rows              (q7_rows),
      .q7_poison            (q7_poison),
      .q7_wmask             (q7_wmask),
      .q7_read_ue           (q7_read_ue),
      .q3_kind              (q3_kind),
      .q3_beat              (q3_beat),
      .q5_kind              (q5_kind),
      .q5_index             (q5_index),
      .q5_beat              (q5_beat),
      .q5_data              (q5_data),
      .q5_poison            (q5_poison),
      .q7_index             (q7_index),
      .q8_kind              (q8_kind),
      .q8_index             (q8_index),
      .q8_rows              (q8_rows),
      .q8_wmask             (q8_wmask),
      .rdo_way_pseudo       (rdo_way_pseudo),
      .scrub_way_pseudo     (scrub_way_pseudo),
      .rdo_accept_valid     (rdo_accept_valid),
      .rdo_accept_index     (rdo_accept_index),
      .rdo_read_valid       (rdo_read_valid),
      .rdo_read_index       (rdo_read_index),
      .rdo_read_kind        (rdo_read_kind),
      .fill_done_valid      (fill_done_valid),
      .fill_done_index      (fill_done_index),
      .scrub_pin_set        (scrub_pin_set),
      .scrub_pin_set_index  (scrub_pin_set_index),
      .scrub_pin_clear      (scrub_pin_clear),
      .scrub_pin_clear_index(scrub_pin_clear_index),
      .scrub_poison         (scrub_poison),
      .ca_rdo_data_valid    (ca_rdo_data_valid),
      .ca_rdo_dest          (ca_rdo_dest),
      .ca_rdo_data          (ca_rdo_data),
      .ca_rdo_poison        (ca_rdo_poison),
      .ca_rdo_dirty         (ca_rdo_dirty)
  );

  // ALU RESULT FIELDS
  wire xr_two = xr_tag[TAG_TWO];
  wire [1:0] xr_corr = xr_tag[TAG_CORR_LSB+:2];
  wire [1:0] xr_ue = xr_tag[TAG_UE_LSB+:2];

  // DATA BANKS
  reg [NUM_BANK-1:0] bank_en;
  reg [NUM_BANK-1:0] bank_we;
  reg [NUM_BANK*INDEX_W-1:0] bank_addr;
  reg [NUM_BANK*ROW_DATA_W-1:0] bank_wrow;  // {poison, data} per bank
  wire [NUM_BANK*ROW_W-1:0] bank_rdata;
  wire [NUM_BANK*ROW_CHECK_W-1:0] bank_check;
  wire [NUM_BANK*ROW_DATA_W-1:0] dec_row;
  wire [NUM_BANK*ROW_CHECK_W-1:0] dec_syndrome;
  wire [NUM_BANK-1:0] dec_ce;
  wire [NUM_BANK-1:0] dec_ue;

  reg [NUM_BANK-1:0] atomic_rd5;
  reg [NUM_BANK-1:0] pseudo_rd5;
  reg [NUM_BANK-1:0] atomic_rd6_reg;
  reg [NUM_BANK-1:0] pseudo_rd6_reg;
  reg [NUM_BANK-1:0] atomic_rd7_reg;
  reg [NUM_BANK-1:0] pseudo_rd7_reg;

  wire [BANK_W-1:0] a5_bank1 = a5_bank_reg + {{(BANK_W - 1) {1'b0}}, 1'b1};
  wire [BANK_W-1:0] xr_bank0 = xr_gran[GRAN_BANK_LSB+:BANK_W];
  wire [BANK_W-1:0] xr_bank1 = xr_gran[GRAN1_LSB+GRAN_BANK_LSB+:BANK_W];
  wire [INDEX_W-1:0] xr_index0 = xr_gran[GRAN_INDEX_LSB+:INDEX_W];
  wire [INDEX_W-1:0] xr_index1 = xr_gran[GRAN1_LSB+GRAN_INDEX_LSB+:INDEX_W];
  wire [1:0] xr_need = {xr_two, 1'b1} & (xr_wr_en | xr_corr | xr_ue) & {2{xr_valid}};

  always @(*) begin
    atomic_rd5 = NO_BANK;
    if (a5_valid_reg) begin
      atomic_rd5 = (a5_skip_reg[0] ? NO_BANK : (ONE_BANK << a5_bank_reg)) |
          ((a5_two_reg && !a5_skip_reg[1]) ? (ONE_BANK << a5_bank1) : NO_BANK);
    end
    pseudo_rd5 = ((q5_kind == PS_RDO) || (q5_kind == PS_SCRUB)) ? ALL_BANKS : NO_BANK;

    for (port_bank = 0; port_bank < RFA_NUM_BANK; port_bank = port_bank + 1) begin
      bank_en[port_bank] = 1'b0;
      bank_we[port_bank] = 1'b0;
      bank_addr[port_bank*INDEX_W+:INDEX_W] = a5_index_reg;
      bank_wrow[port_bank*ROW_DATA_W+:ROW_DATA_W] = {
        xr_row_poison[0] | xr_ue[0], xr_row[GRAN_W-1:0]
      };
      if (atomic_rd5[port_bank]) begin
        bank_en[port_bank] = 1'b1;
      end
      if (pseudo_rd5[port_bank]) begin
        bank_en[port_bank] = 1'b1;
        bank_addr[port_bank*INDEX_W+:INDEX_W] = q5_index;
      end
      if ((q5_kind == PS_FILL) && (port_bank[BEAT_BANK_W] == q5_beat)) begin
        bank_en[port_bank] = 1'b1;
        bank_we[port_bank] = 1'b1;
        bank_addr[port_bank*INDEX_W+:INDEX_W] = q5_index;
        bank_wrow[port_bank*ROW_DATA_W+:ROW_DATA_W] = {
          q5_poison[port_bank[BEAT_BANK_W-1:0]], q5_data[port_bank[BEAT_BANK_W-1:0]*GRAN_W+:GRAN_W]
        };
      end
      if ((q8_kind == PS_SCRUB) && q8_wmask[port_bank]) begin
        bank_en[port_bank] = 1'b1;
        bank_we[port_bank] = 1'b1;
        bank_addr[port_bank*INDEX_W+:INDEX_W] = q8_index;
        bank_wrow[port_bank*ROW_DATA_W+:ROW_DATA_W] = q8_rows[port_bank*ROW_DATA_W+:ROW_DATA_W];
      end
      if (xr_need[0] && (xr_bank0 == port_bank[BANK_W-1:0])) begin
        bank_en[port_bank] = 1'b1;
        bank_we[port_bank] = 1'b1;
        bank_addr[port_bank*INDEX_W+:INDEX_W] = xr_index0;
        bank_wrow[port_bank*ROW_DATA_W+:ROW_DATA_W] = {
          xr_row_poison[0] | xr_ue[0], xr_row[GRAN_W-1:0]
        };
      end
      if (xr_need[1] && (xr_bank1 == port_bank[BANK_W-1:0])) begin
        bank_en[port_bank] = 1'b1;
        bank_we[port_bank] = 1'b1;
        bank_addr[port_bank*INDEX_W+:INDEX_W] = xr_index1;
        bank_wrow[port_bank*ROW_DATA_W+:ROW_DATA_W] = {
          xr_row_poison[1] | xr_ue[1], xr_row[GRAN_W+:GRAN_W]
        };
      end
    end
  end

  genvar gb;
  generate
    for (gb = 0; gb < RFA_NUM_BANK; gb = gb + 1) begin : gen_bank
      rfa_secded_enc #(
          .DATA_W (RFA_ROW_DATA_W),
          .CHECK_W(RFA_ROW_CHECK_W)
      ) u_enc (
          .data (bank_wrow[gb*ROW_DATA_W+:ROW_DATA_W]),
          .check(bank_check[gb*ROW_CHECK_W+:ROW_CHECK_W])
      );

      rfa_ram_sp #(
          .DEPTH(NUM_WAYS_ALL),
          .WIDTH(ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en[gb]),
          .we   (bank_we[gb]),
          .addr (bank_addr[gb*INDEX_W+:INDEX_W]),
          .wdata({bank_check[gb*ROW_CHECK_W+:ROW_CHECK_W], bank_wrow[gb*ROW_DATA_W+:ROW_DATA_W]}),
          .rdata(bank_rdata[gb*ROW_W+:ROW_W])
      );

      rfa_secded_dec #(
          .DATA_W (RFA_ROW_DATA_W),
          .CHECK_W(RFA_ROW_CHECK_W)
      ) u_dec (
          .data_in   (bank_rdata[gb*ROW_W+:ROW_DATA_W]),
          .check_in  (bank_rdata[gb*ROW_W+ROW_DATA_W+:ROW_CHECK_W]),
          .data_out  (dec_row[gb*ROW_DATA_W+:ROW_DATA_W]),
          .syndrome  (dec_syndrome[gb*ROW_CHECK_W+:ROW_CHECK_W]),
          .single_err(dec_ce[gb]),
          .double_err(dec_ue[gb])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      atomic_rd6_reg <= NO_BANK;
      pseudo_rd6_reg <= NO_BANK;
      atomic_rd7_reg <= NO_BANK;
      pseudo_rd7_reg <= NO_BANK;
    end else begin
      atomic_rd6_reg <= atomic_rd5;
      pseudo_rd6_reg <= pseudo_rd5;
      atomic_rd7_reg <= atomic_rd6_reg;
      pseudo_rd7_reg <= pseudo_rd6_reg;
    end
  end

  assign q7_read_ue = (dec_ue & pseudo_rd7_reg) != NO_BANK;

  // S7 CORRECTION AND ERROR REPORT
  rfa_cache_correct #(
      .INDEX_W       (INDEX_W),
      .GRAN_ID_W     (GRAN_ID_W),
      .VALUE_OFFSET_W(VALUE_OFFSET_W),
      .PASS_TAG_W    (PASS_TAG_W),
      .ID_W          (ID_W)
  ) u_correct (
      .clk            (clk),
      .rst_n          (rst_n),
      .a7_valid       (a7_valid_reg),
      .a7_index       (a7_index_reg),
      .a7_bank        (a7_bank_reg),
      .a7_two         (a7_two_reg),
      .a7_opc         (a7_opc_reg),
      .a7_size        (a7_size_reg),
      .a7_offset      (a7_offset_reg),
      .a7_id          (a7_id_reg),
      .atomic_read    (atomic_rd7_reg),
      .pseudo_read    (pseudo_rd7_reg),
      .pseudo_index   (q7_index),
      .bank_rdata     (bank_rdata),
      .dec_row        (dec_row),
      .dec_syndrome   (dec_syndrome),
      .dec_ce         (dec_ce),
      .dec_ue         (dec_ue),
      .op_opnd        (op_opnd),
      .op_dbe         (op_dbe),
      .xr_valid       (xr_valid),
      .xr_two         (xr_two),
      .xr_gran        (xr_gran),
      .xr_row         (xr_row),
      .xr_row_poison  (xr_row_poison),
      .xr_ue          (xr_ue),
      .ax_valid       (ax_valid),
      .ax_opc         (ax_opc),
      .ax_size        (ax_size),
      .ax_offset      (ax_offset),
      .ax_gran        (ax_gran),
      .ax_old_data    (ax_old_data),
      .ax_old_poison  (ax_old_poison),
      .ax_opnd        (ax_opnd),
      .ax_opnd_dbe    (ax_opnd_dbe),
      .ax_tag         (ax_tag),
      .pseudo_rows    (q7_rows),
      .pseudo_poison  (q7_poison),
      .pseudo_wmask   (q7_wmask),
      .ca_ce          (ca_ce),
      .ca_ue          (ca_ue),
      .ca_ce_count    (ca_ce_count),
      .ca_ue_count    (ca_ue_count),
      .ca_err_row     (ca_err_row),
      .ca_err_syndrome(ca_err_syndrome)
  );

  // S10 AND S12: WRITE, COMPLETION, EVENTS
  assign write_valid = xr_need[0];
  assign write_index = xr_index0;
  // Only an uncorrectable read marks the way for quarantine. Poison that came with the
  // grant is kept in the row but is no SRAM error.
  assign write_poison = xr_ue[0];
  assign write_dirty = (xr_wr_en != 2'd0) && (xr_status == RFA_ST_OK);
  assign write1_valid = xr_need[1];
  assign write1_index = xr_index1;
  assign write1_poison = xr_ue[1];

  assign cp_valid = xr_valid;
  assign cp_pool = xr_tag[TAG_ID_LSB+ID_POOL_LSB+:RFA_POOL_W];
  assign cp_seq = xr_tag[TAG_ID_LSB+ID_SEQ_LSB+:RFA_SEQ_W];
  assign cp_rid = xr_tag[TAG_ID_LSB+ID_RID_LSB+:RFA_RID_W];
  assign cp_entry = xr_tag[TAG_ID_LSB+ID_ENTRY_LSB+:RFA_TRK_W];
  assign cp_status = xr_status;
  assign cp_value = xr_value;

  // An FADD in S11 was issued ahead of the MON_ARM in S10 but writes one cycle later. Hold
  // the arm back a cycle so that it meets that WRITE event, which the monitors take as
  // ordered before the arm.
  wire mon_done = xr_valid && xr_tag[TAG_ID_LSB+ID_MON] && (xr_status == RFA_ST_OK);
  reg  mon_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ca_ev_valid  <= {(EV_WRITE + 1) {1'b0}};
      ca_mon_valid <= 1'b0;
      mon_held_reg <= 1'b0;
    end else begin
      ca_ev_valid[EV_FILL_DONE] <= fill_done_valid;
      ca_ev_valid[EV_LOST] <= rdo_read_valid;
      ca_ev_valid[EV_WRITE] <= xr_valid && (xr_wr_en != 2'd0) && (xr_status == RFA_ST_OK);
      ca_mon_valid <= (mon_done && !late_valid_reg[11]) || mon_held_reg;
      mon_held_reg <= mon_done && late_valid_reg[11];
    end
  end

  always @(posedge clk) begin
    ca_ev_set[EV_FILL_DONE*RFA_SET_W+:RFA_SET_W] <= fill_done_index[INDEX_W-1:WAY_W];
    ca_ev_way[EV_FILL_DONE*WAY_W+:WAY_W]         <= fill_done_index[WAY_W-1:0];
    ca_ev_set[EV_LOST*RFA_SET_W+:RFA_SET_W]      <= rdo_read_index[INDEX_W-1:WAY_W];
    ca_ev_way[EV_LOST*WAY_W+:WAY_W]              <= rdo_read_index[WAY_W-1:0];
    ca_ev_lost_yield                             <= (rdo_read_kind == RK_YIELD);
    ca_ev_set[EV_WRITE*RFA_SET_W+:RFA_SET_W]     <= xr_gran[GRAN_SET_LSB+:RFA_SET_W];
    ca_ev_way[EV_WRITE*WAY_W+:WAY_W]             <= xr_gran[GRAN_WAY_LSB+:WAY_W];
    if (!mon_held_reg) begin
      ca_mon_rid <= xr_tag[TAG_ID_LSB+ID_RID_LSB+:RFA_RID_W];
      ca_mon_set <= xr_gran[GRAN_SET_LSB+:RFA_SET_W];
      ca_mon_way <= xr_gran[GRAN_WAY_LSB+:WAY_W];
    end
  end

endmodule
