// Atomic line cache: tag stage, eight-bank data array and the shared access pipeline.
`include "rfa_widths.vh"

module rfa_cache #(
    parameter integer NUM_SET = `RFA_NUM_SET,
    parameter integer SET_W = $clog2(NUM_SET),
    parameter integer STATE_W = 3,  // way state encoding
    parameter integer SNOOP_KIND_W = 3,
    parameter integer INDEX_W = SET_W + `RFA_WAY_W,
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
    output wire [      SET_W-1:0] ca_lk_set,
    output wire [ `RFA_WAY_W-1:0] ca_lk_way,
    output wire [    STATE_W-1:0] ca_lk_state,
    input  wire                   tr_chain_end_valid,
    input  wire [      SET_W-1:0] tr_chain_end_set,
    input  wire [ `RFA_WAY_W-1:0] tr_chain_end_way,

    // SNOOP MATCH
    input  wire                    co_snp_valid,
    input  wire [ `RFA_LINE_W-1:0] co_snp_line,
    output wire [SNOOP_KIND_W-1:0] ca_snp_kind,
    output wire [       SET_W-1:0] ca_snp_set,
    output wire [  `RFA_WAY_W-1:0] ca_snp_way,

    // MISSES
    input  wire                   tr_miss_valid,
    input  wire [`RFA_LINE_W-1:0] tr_miss_line,
    input  wire                   tr_miss_new,
    input  wire                   co_mb_ok,
    output wire                   ca_miss_ack,
    output wire [      SET_W-1:0] ca_miss_set,
    output wire [ `RFA_WAY_W-1:0] ca_miss_way,
    output wire                   ca_mb_alloc,
    output wire [      SET_W-1:0] ca_mb_set,
    output wire [ `RFA_WAY_W-1:0] ca_mb_way,
    output wire [`RFA_LINE_W-1:0] ca_mb_line,
    output wire                   ca_vic_valid,
    output wire [`RFA_LINE_W-1:0] ca_vic_line,
    output wire [    NUM_SET-1:0] ca_set_usable,

    // SET PRESSURE AND QUARANTINE
    input  wire                            tr_press_valid,
    input  wire [               SET_W-1:0] tr_press_set,
    input  wire [          `RFA_WAY_W-1:0] tr_press_way,
    input  wire                            tr_rdo_wait,
    output wire                            ca_yld_valid,
    output wire [               SET_W-1:0] ca_yld_set,
    output wire [          `RFA_WAY_W-1:0] ca_yld_way,
    output wire [         `RFA_LINE_W-1:0] ca_yld_line,
    input  wire                            co_yld_ready,
    input  wire [NUM_SET*`RFA_NUM_WAY-1:0] er_quarantine,
    output wire                            ca_qrt_valid,
    output wire [               SET_W-1:0] ca_qrt_set,
    output wire [          `RFA_WAY_W-1:0] ca_qrt_way,

    // HOLD ARM
    output wire [             1:0] ca_hold_valid,  // [0] snoop match, [1] yield taken
    output wire [     2*SET_W-1:0] ca_hold_set,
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
    input wire [SET_W-1:0] is_set,
    input wire [`RFA_WAY_W-1:0] is_way,
    input wire [`RFA_BANK_W-1:0] is_bank,
    input wire [1:0] is_skip_read,  // per granule of a CAS128
    input wire [`RFA_OPC_W-1:0] is_opc,
    input wire [`RFA_SIZE_W-1:0] is_size,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   OFFSET_W-1:0] is_offset,     // bank bits come as is_bank, the checker compares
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

    // ALU WRITE (S10, S12) AND COMPLETION (S10)
    input wire                     xr_valid,
    input wire [  2*GRAN_ID_W-1:0] xr_gran,
    input wire [              1:0] xr_wr_en,
    input wire [2*`RFA_GRAN_W-1:0] xr_row,
    input wire [              1:0] xr_row_poison,
    input wire [`RFA_STATUS_W-1:0] xr_status,
    input wire [   PASS_TAG_W-1:0] xr_tag,
    input wire                     xc_valid,
    input wire [`RFA_STATUS_W-1:0] xc_status,
    input wire [ `RFA_VALUE_W-1:0] xc_value,
    input wire [   PASS_TAG_W-1:0] xc_tag,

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
    input  wire [                  SET_W-1:0] co_fill_set,
    input  wire [             `RFA_WAY_W-1:0] co_fill_way,
    input  wire                               co_fill_beat,
    input  wire [            `RFA_BEAT_W-1:0] co_fill_data,
    input  wire [`RFA_BEAT_W/`RFA_GRAN_W-1:0] co_fill_poison,
    output wire                               ca_fill_ready,

    // READ-OUTS
    input  wire                         co_rdo_valid,
    input  wire [            SET_W-1:0] co_rdo_set,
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
    output wire [2:0] ca_ev_valid,  // [0] FILL_DONE, [1] LOST, [2] WRITE
    output wire [3*SET_W-1:0] ca_ev_set,
    output wire [3*`RFA_WAY_W-1:0] ca_ev_way,
    output wire ca_ev_lost_yield,  // with LOST: a yield read-out, the way left the chain
    output wire ca_mon_valid,
    output wire [`RFA_RID_W-1:0] ca_mon_rid,
    output wire [SET_W-1:0] ca_mon_set,
    output wire [`RFA_WAY_W-1:0] ca_mon_way,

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
  localparam integer NUM_WAYS_ALL = NUM_SET * RFA_NUM_WAY;
  localparam integer ROW_DATA_W = RFA_ROW_DATA_W;  // {poison, data}
  localparam integer ROW_W = RFA_ROW_W;  // {check, poison, data}
  localparam integer ROW_CHECK_W = RFA_ROW_CHECK_W;
  localparam integer BEAT_BANKS = RFA_BEAT_W / RFA_GRAN_W;
  localparam integer LATE_FIRST = 8;
  localparam integer LATE_LAST = 12;
  localparam integer READ_KIND_W = 2;
  localparam integer PSEUDO_KIND_W = 2;

  // GRANULE ID FIELDS
  localparam integer GRAN_BANK_LSB = 0;
  localparam integer GRAN_INDEX_LSB = BANK_W;
  localparam integer GRAN1_LSB = GRAN_ID_W;  // second granule of a CAS128

  // ATOMIC ID {mon_arm, pool, seq, rid, entry}
  localparam integer ID_W = 1 + RFA_POOL_W + RFA_SEQ_W + RFA_RID_W + RFA_TRK_W;

  // AX_TAG FIELDS
  localparam integer TAG_SPARE_W = 5;
  localparam integer TAG_UE_LSB = TAG_SPARE_W;
  localparam integer TAG_CORR_LSB = TAG_UE_LSB + 2;
  localparam integer TAG_TWO = TAG_CORR_LSB + 2;
  localparam integer TAG_ID_LSB = TAG_TWO + 1;

  localparam [NUM_BANK-1:0] NO_BANK = {NUM_BANK{1'b0}};

  // TAG STAGE
  wire [NUM_WAYS_ALL*STATE_W-1:0] way_state;
  wire [        NUM_WAYS_ALL-1:0] way_pinned;
  wire [        NUM_WAYS_ALL-1:0] way_rdo_due;
  wire [        NUM_WAYS_ALL-1:0] way_dirty;
  wire [        NUM_WAYS_ALL-1:0] way_victim_dirty;
  wire [        NUM_WAYS_ALL-1:0] way_yield;

  wire                            fill_done_valid;
  wire [             INDEX_W-1:0] fill_done_index;
  wire                            rdo_accept_valid;
  wire [             INDEX_W-1:0] rdo_accept_index;
  wire                            rdo_read_valid;
  wire [             INDEX_W-1:0] rdo_read_index;
  wire [         READ_KIND_W-1:0] rdo_read_kind;
  wire                            write_valid;
  wire [             INDEX_W-1:0] write_index;
  wire                            write_poison;
  wire                            write_dirty;
  wire                            write1_valid;
  wire [             INDEX_W-1:0] write1_index;
  wire                            write1_poison;
  wire                            scrub_pin_set;
  wire [             INDEX_W-1:0] scrub_pin_set_index;
  wire                            scrub_pin_clear;
  wire [             INDEX_W-1:0] scrub_pin_clear_index;
  wire                            scrub_poison;

  rfa_cache_tags #(
      .NUM_SET(NUM_SET)
  ) u_tags (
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
      .tr_miss_new          (tr_miss_new),
      .co_mb_ok             (co_mb_ok),
      .ca_miss_ack          (ca_miss_ack),
      .ca_miss_set          (ca_miss_set),
      .ca_miss_way          (ca_miss_way),
      .ca_miss_line         (ca_mb_line),
      .ca_vic_valid         (ca_vic_valid),
      .ca_vic_line          (ca_vic_line),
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

  // The miss buffer is allocated with the registered acknowledge
  assign ca_mb_alloc = ca_miss_ack;
  assign ca_mb_set   = ca_miss_set;
  assign ca_mb_way   = ca_miss_way;

  // ATOMIC STAGES (S5 TO S12)
  wire                        is_two = (is_opc == RFA_OP_CAS128);
  wire                        is_fp = (is_opc == RFA_OP_FADD);
  wire [         INDEX_W-1:0] is_index = {is_set, is_way};
  wire [            ID_W-1:0] is_id = {is_opc == RFA_OP_MON_ARM, is_pool, is_seq, is_rid, is_entry};

  wire                        a5_valid_reg;
  wire [         INDEX_W-1:0] a5_index_reg;
  wire [          BANK_W-1:0] a5_bank_reg;
  wire                        a5_two_reg;
  wire [                 1:0] a5_skip_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        a6_valid_reg;  // read by the bound checker
  wire [         INDEX_W-1:0] a6_index_reg;
  wire [          BANK_W-1:0] a6_bank_reg;
  wire                        a6_two_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        a7_valid_reg;
  wire [         INDEX_W-1:0] a7_index_reg;
  wire [          BANK_W-1:0] a7_bank_reg;
  wire                        a7_two_reg;
  wire [       RFA_OPC_W-1:0] a7_opc_reg;
  wire [      RFA_SIZE_W-1:0] a7_size_reg;
  wire [  VALUE_OFFSET_W-1:0] a7_offset_reg;
  wire [            ID_W-1:0] a7_id_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LATE_LAST:LATE_FIRST] late_valid_reg;  // S11 read here, the rest by the checker
  wire [LATE_LAST:LATE_FIRST] late_two_reg;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        rdo_way_atomic;
  wire                        scrub_way_atomic;
  wire [         INDEX_W-1:0] rdo_index = {co_rdo_set, co_rdo_way};
  wire [         INDEX_W-1:0] scrub_ptr;
  wire                        vic_alloc = ca_mb_alloc && ca_vic_valid;
  wire [         INDEX_W-1:0] vic_index = {ca_mb_set, ca_mb_way};
  wire                        vic_way_atomic;

  rfa_cache_stages #(
      .INDEX_W       (INDEX_W),
      .VALUE_OFFSET_W(VALUE_OFFSET_W),
      .ID_W          (ID_W),
      .LATE_FIRST    (LATE_FIRST),
      .LATE_LAST     (LATE_LAST)
  ) u_stages (
      .clk             (clk),
      .rst_n           (rst_n),
      .is_valid        (is_valid),
      .is_index        (is_index),
      .is_bank         (is_bank),
      .is_two          (is_two),
      .is_fp           (is_fp),
      .is_skip_read    (is_skip_read),
      .is_opc          (is_opc),
      .is_size         (is_size),
      .is_offset       (is_offset[VALUE_OFFSET_W-1:0]),
      .is_id           (is_id),
      .a5_valid_reg    (a5_valid_reg),
      .a5_index_reg    (a5_index_reg),
      .a5_bank_reg     (a5_bank_reg),
      .a5_two_reg      (a5_two_reg),
      .a5_skip_reg     (a5_skip_reg),
      .a6_valid_reg    (a6_valid_reg),
      .a6_index_reg    (a6_index_reg),
      .a6_bank_reg     (a6_bank_reg),
      .a6_two_reg      (a6_two_reg),
      .a7_valid_reg    (a7_valid_reg),
      .a7_index_reg    (a7_index_reg),
      .a7_bank_reg     (a7_bank_reg),
      .a7_two_reg      (a7_two_reg),
      .a7_opc_reg      (a7_opc_reg),
      .a7_size_reg     (a7_size_reg),
      .a7_offset_reg   (a7_offset_reg),
      .a7_id_reg       (a7_id_reg),
      .late_valid_reg  (late_valid_reg),
      .late_two_reg    (late_two_reg),
      .rdo_index       (rdo_index),
      .scrub_index     (scrub_ptr),
      .rdo_way_atomic  (rdo_way_atomic),
      .scrub_way_atomic(scrub_way_atomic),
      .vic_index       (vic_index),
      .vic_way_atomic  (vic_way_atomic)
  );

  // Pseudo-operation chosen this cycle
  wire [      PSEUDO_KIND_W-1:0] sel_kind;

  // Pseudo-operation stages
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
  wire                           vic_way_pseudo;
  wire                           q7_read_ue;

  // ISSUE SLOTS AND PSEUDO-OPERATION CHOICE
  wire [            INDEX_W-1:0] fill_index = {co_fill_set, co_fill_way};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            RFA_TRK_W:0] inflight;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           rdo_way_busy = rdo_way_atomic || rdo_way_pseudo;
  wire                           scrub_way_busy = scrub_way_atomic || scrub_way_pseudo;
  wire                           vic_way_busy = vic_way_atomic || vic_way_pseudo;

  rfa_cache_issue #(
      .NUM_SET(NUM_SET)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .is_valid          (is_valid),
      .is_bank           (is_bank),
      .is_skip_read      (is_skip_read),
      .is_two            (is_two),
      .is_fp             (is_fp),
      .xc_valid          (xc_valid),
      .rs_cq_free        (rs_cq_free),
      .tr_claim_valid    (tr_claim_valid),
      .tr_claim_mask     (tr_claim_mask),
      .tr_claim_fp       (tr_claim_fp),
      .co_fill_valid     (co_fill_valid),
      .fill_index        (fill_index),
      .co_fill_beat      (co_fill_beat),
      .co_rdo_valid      (co_rdo_valid),
      .rdo_index         (rdo_index),
      .co_rdo_snoop      (co_rdo_dest[RFA_MB_W]),
      .rdo_way_busy      (rdo_way_busy),
      .scrub_way_busy    (scrub_way_busy),
      .vic_alloc         (vic_alloc),
      .vic_index         (vic_index),
      .vic_way_busy      (vic_way_busy),
      .tr_miss_valid     (tr_miss_valid),
      .tr_miss_set       (tr_miss_line[SET_W-1:0]),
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
      .vic_index            (vic_index),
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
      .vic_way_pseudo       (vic_way_pseudo),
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
  wire [NUM_BANK-1:0] bank_en;
  wire [NUM_BANK-1:0] bank_we;
  wire [NUM_BANK*INDEX_W-1:0] bank_addr;
  wire [NUM_BANK*ROW_DATA_W-1:0] bank_wrow;  // {poison, data} per bank
  wire [NUM_BANK*ROW_W-1:0] bank_rdata;
  wire [NUM_BANK*ROW_CHECK_W-1:0] bank_check;
  wire [NUM_BANK*ROW_DATA_W-1:0] dec_row;
  wire [NUM_BANK*ROW_CHECK_W-1:0] dec_syndrome;
  wire [NUM_BANK-1:0] dec_ce;
  wire [NUM_BANK-1:0] dec_ue;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_BANK-1:0] atomic_rd5;  // read by the bound checker
  wire [NUM_BANK-1:0] pseudo_rd5;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_BANK-1:0] atomic_rd7_reg;
  wire [NUM_BANK-1:0] pseudo_rd7_reg;

  wire [BANK_W-1:0] xr_bank0 = xr_gran[GRAN_BANK_LSB+:BANK_W];
  wire [BANK_W-1:0] xr_bank1 = xr_gran[GRAN1_LSB+GRAN_BANK_LSB+:BANK_W];
  wire [INDEX_W-1:0] xr_index0 = xr_gran[GRAN_INDEX_LSB+:INDEX_W];
  wire [INDEX_W-1:0] xr_index1 = xr_gran[GRAN1_LSB+GRAN_INDEX_LSB+:INDEX_W];
  wire [1:0] xr_need = {xr_two, 1'b1} & (xr_wr_en | xr_corr | xr_ue) & {2{xr_valid}};

  rfa_cache_port #(
      .INDEX_W      (INDEX_W),
      .PSEUDO_KIND_W(PSEUDO_KIND_W)
  ) u_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .a5_valid      (a5_valid_reg),
      .a5_index      (a5_index_reg),
      .a5_bank       (a5_bank_reg),
      .a5_two        (a5_two_reg),
      .a5_skip       (a5_skip_reg),
      .q5_kind       (q5_kind),
      .q5_index      (q5_index),
      .q5_beat       (q5_beat),
      .q5_data       (q5_data),
      .q5_poison     (q5_poison),
      .q8_kind       (q8_kind),
      .q8_index      (q8_index),
      .q8_rows       (q8_rows),
      .q8_wmask      (q8_wmask),
      .xr_need       (xr_need),
      .xr_bank0      (xr_bank0),
      .xr_bank1      (xr_bank1),
      .xr_index0     (xr_index0),
      .xr_index1     (xr_index1),
      .xr_row        (xr_row),
      .xr_row_poison (xr_row_poison),
      .xr_ue         (xr_ue),
      .bank_en       (bank_en),
      .bank_we       (bank_we),
      .bank_addr     (bank_addr),
      .bank_wrow     (bank_wrow),
      .atomic_rd5    (atomic_rd5),
      .pseudo_rd5    (pseudo_rd5),
      .atomic_rd7_reg(atomic_rd7_reg),
      .pseudo_rd7_reg(pseudo_rd7_reg)
  );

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
  assign write_valid   = xr_need[0];
  assign write_index   = xr_index0;
  // Only an uncorrectable read marks the way for quarantine. Poison that came with the
  // grant is kept in the row but is no SRAM error.
  assign write_poison  = xr_ue[0];
  assign write_dirty   = (xr_wr_en != 2'd0) && (xr_status == RFA_ST_OK);
  assign write1_valid  = xr_need[1];
  assign write1_index  = xr_index1;
  assign write1_poison = xr_ue[1];

  rfa_cache_done #(
      .SET_W      (SET_W),
      .INDEX_W    (INDEX_W),
      .PASS_TAG_W (PASS_TAG_W),
      .READ_KIND_W(READ_KIND_W),
      .TAG_ID_LSB (TAG_ID_LSB)
  ) u_done (
      .clk             (clk),
      .rst_n           (rst_n),
      .xr_valid        (xr_valid),
      .xr_index        (xr_index0),
      .xr_wr_en        (xr_wr_en),
      .xr_status       (xr_status),
      .xr_tag          (xr_tag),
      .xc_valid        (xc_valid),
      .xc_status       (xc_status),
      .xc_value        (xc_value),
      .xc_tag          (xc_tag),
      .fadd_in_s11     (late_valid_reg[11]),
      .fill_done_valid (fill_done_valid),
      .fill_done_index (fill_done_index),
      .rdo_read_valid  (rdo_read_valid),
      .rdo_read_index  (rdo_read_index),
      .rdo_read_kind   (rdo_read_kind),
      .cp_valid        (cp_valid),
      .cp_entry        (cp_entry),
      .cp_rid          (cp_rid),
      .cp_seq          (cp_seq),
      .cp_pool         (cp_pool),
      .cp_status       (cp_status),
      .cp_value        (cp_value),
      .ca_ev_valid     (ca_ev_valid),
      .ca_ev_set       (ca_ev_set),
      .ca_ev_way       (ca_ev_way),
      .ca_ev_lost_yield(ca_ev_lost_yield),
      .ca_mon_valid    (ca_mon_valid),
      .ca_mon_rid      (ca_mon_rid),
      .ca_mon_set      (ca_mon_set),
      .ca_mon_way      (ca_mon_way)
  );

endmodule
