// Ribbonfish-AMO far-atomics unit for one home-node slice.
`include "rfa_widths.vh"
module rfa_top #(
    parameter integer ENABLE_FP = 1,
    parameter integer ENABLE_CAS128 = 1,
    parameter integer ENABLE_SYNC = 1,
    parameter integer RSP_CREDITS = `RFA_RSP_CREDITS,
    parameter integer EVT_CREDITS = `RFA_EVT_CREDITS,
    parameter integer HREQ_CREDITS = `RFA_HREQ_CREDITS,
    parameter integer SNPRSP_CREDITS = `RFA_SNPRSP_CREDITS
) (
    input wire clk,
    input wire rst_n,

    // REQUESTS FROM THE MESH
    input  wire                      s_req_valid,
    input  wire [    `RFA_REQ_W-1:0] s_req_flit,
    input  wire [`RFA_REQ_PAR_W-1:0] s_req_par,
    output wire                      s_req_credit,

    // RESPONSES TO THE MESH
    output wire                      m_rsp_valid,
    output wire [    `RFA_RSP_W-1:0] m_rsp_flit,
    output wire [`RFA_RSP_PAR_W-1:0] m_rsp_par,
    input  wire                      m_rsp_credit,

    // WAKE AND BARRIER EVENTS
    output wire                      m_evt_valid,
    output wire [    `RFA_EVT_W-1:0] m_evt_flit,
    output wire [`RFA_EVT_PAR_W-1:0] m_evt_par,
    input  wire                      m_evt_credit,

    // REQUESTS TO THE HOME NODE
    output wire                       m_hreq_valid,
    output wire [    `RFA_HREQ_W-1:0] m_hreq_flit,
    output wire [`RFA_HREQ_PAR_W-1:0] m_hreq_par,
    input  wire                       m_hreq_credit,

    // GRANTS FROM THE HOME NODE
    input  wire                       s_hgnt_valid,
    input  wire [    `RFA_HGNT_W-1:0] s_hgnt_flit,
    input  wire [`RFA_HGNT_PAR_W-1:0] s_hgnt_par,
    output wire                       s_hgnt_credit,

    // SNOOPS FROM THE HOME NODE
    input  wire                      s_snp_valid,
    input  wire [    `RFA_SNP_W-1:0] s_snp_flit,
    input  wire [`RFA_SNP_PAR_W-1:0] s_snp_par,
    output wire                      s_snp_credit,

    // SNOOP RESPONSES TO THE HOME NODE
    output wire                         m_snprsp_valid,
    output wire [    `RFA_SNPRSP_W-1:0] m_snprsp_flit,
    output wire [`RFA_SNPRSP_PAR_W-1:0] m_snprsp_par,
    input  wire                         m_snprsp_credit,

    // APB4 CONFIGURATION
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`RFA_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`RFA_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`RFA_APB_STRB_W-1:0] s_apb_pstrb,
    input  wire [`RFA_APB_PROT_W-1:0] s_apb_pprot,
    output wire [`RFA_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    output wire irq
);

  `include "rfa_defs.vh"

  // LOCAL WIDTHS
  localparam integer WAY_STATE_W = RFA_WAY_STATE_W;
  localparam integer DQ_CLASS_W = RFA_DQ_CLASS_W;
  localparam integer BAR_OPND_W = RFA_BAR_W + RFA_GEN_W;  // barrier id and generation
  localparam integer NUM_OP_GRAN = RFA_NUM_OP_GRAN;
  localparam integer LINE_OFFSET_W = $clog2(RFA_LINE_BYTES);
  localparam integer OP_OFFSET_W = $clog2(NUM_OP_GRAN * RFA_GRAN_W / 8);
  localparam integer GRAN_ID_W = RFA_SET_W + RFA_WAY_W + RFA_BANK_W;
  localparam integer ALU_TAG_W = RFA_ALU_TAG_W;
  localparam integer CQ_FREE_W = $clog2(RFA_NUM_TRK + 1);
  localparam integer BEAT_POISON_W = RFA_BEAT_W / RFA_GRAN_W;
  localparam integer RDO_DEST_W = 1 + RFA_MB_W;  // snoop flag and slot
  localparam integer NUM_EVENT = RFA_NUM_EVENT;
  localparam integer NUM_HOLD = RFA_NUM_HOLD;
  localparam integer SNP_KIND_W = RFA_SNOOP_KIND_W;
  localparam integer BANK_COUNT_W = $clog2(RFA_NUM_BANK + 1);
  localparam integer NUM_POOL_COPY = RFA_NUM_POOL_COPY;
  localparam integer WB_ROW_ID_W = RFA_MB_W + 1;  // slot and beat
  localparam integer HOME_TYPE_W = RFA_HOME_TYPE_W;
  localparam integer MEMBER_W = RFA_RID_W + 1;  // barrier member count
  localparam integer NUM_IRQ = RFA_NUM_IRQ;
  localparam integer NUM_COUNT = RFA_NUM_COUNT;
  localparam integer SCRUB_INTERVAL_W = RFA_SCRUB_INTERVAL_W;
  localparam integer MISS_TIMEOUT_W = RFA_MISS_TIMEOUT_W;
  localparam integer SYNC_IDLE_W = RFA_SYNC_IDLE_W;
  localparam integer LOG_ROW_W = RFA_LOG_ROW_W;
  localparam integer HOME_LOG_W = RFA_HOME_LOG_W;
  localparam integer QUARANTINE_COUNT_W = $clog2(RFA_NUM_SET * RFA_NUM_WAY + 1);

  // REQUEST LOOKUP (I1)
  wire                               lk_valid;
  wire [             RFA_LINE_W-1:0] lk_line;
  wire                               lk_admit;
  wire                               lk_alloc;
  wire                               ca_lk_hit;
  wire [              RFA_SET_W-1:0] ca_lk_set;
  wire [              RFA_WAY_W-1:0] ca_lk_way;
  wire [            WAY_STATE_W-1:0] ca_lk_state;

  // ALLOCATION (I2)
  wire                               tr_alloc_ok;
  wire                               tr_alloc_two_ok;
  wire                               al_valid;
  wire [              RFA_RID_W-1:0] al_rid;
  wire [              RFA_SEQ_W-1:0] al_seq;
  wire [              RFA_OPC_W-1:0] al_opc;
  wire [             RFA_SIZE_W-1:0] al_size;
  wire [             RFA_ADDR_W-1:0] al_addr;
  wire [             RFA_OPND_W-1:0] al_opnd;
  wire [             RFA_POOL_W-1:0] al_pool;

  // DEDUPLICATION (I1)
  wire                               dq_valid;
  wire [              RFA_RID_W-1:0] dq_rid;
  wire [              RFA_SEQ_W-1:0] dq_seq;
  wire [              RFA_SEQ_W-1:0] dq_ack;
  wire                               dq_commit_new;
  wire                               dq_commit_replay;
  wire [              RFA_RID_W-1:0] dq_commit_rid;
  wire [              RFA_SEQ_W-1:0] dq_commit_seq;
  wire [             RFA_POOL_W-1:0] dq_commit_pool;
  wire [             DQ_CLASS_W-1:0] dd_class;
  wire                               dd_pool_ok;
  wire                               dd_pool_ok_taken;
  wire [             RFA_POOL_W-1:0] dd_pool_idx;
  wire                               dd_ack_err;
  wire [         RFA_RPL_FREE_W-1:0] dd_rpl_free;

  // BARRIER OPERATIONS
  wire                               sy_bar_ready;
  wire                               bo_valid;
  wire [              RFA_RID_W-1:0] bo_rid;
  wire [              RFA_SEQ_W-1:0] bo_seq;
  wire [              RFA_OPC_W-1:0] bo_opc;
  wire [             BAR_OPND_W-1:0] bo_opnd;
  wire [             RFA_POOL_W-1:0] bo_pool;
  wire                               sy_cp_valid;
  wire [              RFA_RID_W-1:0] sy_cp_rid;
  wire [              RFA_SEQ_W-1:0] sy_cp_seq;
  wire [             RFA_POOL_W-1:0] sy_cp_pool;
  wire [           RFA_STATUS_W-1:0] sy_cp_status;
  wire [            RFA_VALUE_W-1:0] sy_cp_value;
  wire                               rs_sy_cp_ready;

  // ISSUE LIMITS (S3)
  wire [           RFA_NUM_BANK-1:0] ca_rd_ok;
  wire [           RFA_NUM_BANK-1:0] ca_wr_ok_int;
  wire [           RFA_NUM_BANK-1:0] ca_wr_ok_fp;
  wire                               ca_cmp_ok_int;
  wire                               ca_cmp_ok_fp;

  // BANK CLAIM (S3)
  wire                               tr_claim_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              RFA_TRK_W-1:0] tr_claim_entry;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           RFA_NUM_BANK-1:0] tr_claim_mask;
  wire                               tr_claim_fp;

  // ISSUE REGISTER (S4)
  wire                               is_valid;
  wire [              RFA_TRK_W-1:0] is_entry;
  wire [              RFA_SET_W-1:0] is_set;
  wire [              RFA_WAY_W-1:0] is_way;
  wire [             RFA_BANK_W-1:0] is_bank;
  wire [            NUM_OP_GRAN-1:0] is_skip_read;
  wire [              RFA_OPC_W-1:0] is_opc;
  wire [             RFA_SIZE_W-1:0] is_size;
  wire [          LINE_OFFSET_W-1:0] is_offset;
  wire [              RFA_RID_W-1:0] is_rid;
  wire [              RFA_SEQ_W-1:0] is_seq;
  wire [             RFA_POOL_W-1:0] is_pool;

  // OPERANDS (S7)
  wire                               op_valid;
  wire [             RFA_OPND_W-1:0] op_opnd;
  wire                               op_dbe;

  // ALU INPUTS (S8)
  wire                               ax_valid;
  wire [              RFA_OPC_W-1:0] ax_opc;
  wire [             RFA_SIZE_W-1:0] ax_size;
  wire [            OP_OFFSET_W-1:0] ax_offset;
  wire [  NUM_OP_GRAN*GRAN_ID_W-1:0] ax_gran;
  wire [ NUM_OP_GRAN*RFA_GRAN_W-1:0] ax_old_data;
  wire [            NUM_OP_GRAN-1:0] ax_old_poison;
  wire [             RFA_OPND_W-1:0] ax_opnd;
  wire                               ax_opnd_dbe;
  wire [              ALU_TAG_W-1:0] ax_tag;

  // ALU WRITE (S10, S12) AND COMPLETION (S10)
  wire                               xr_valid;
  wire [  NUM_OP_GRAN*GRAN_ID_W-1:0] xr_gran;
  wire [            NUM_OP_GRAN-1:0] xr_wr_en;
  wire [ NUM_OP_GRAN*RFA_GRAN_W-1:0] xr_row;
  wire [            NUM_OP_GRAN-1:0] xr_row_poison;
  wire [           RFA_STATUS_W-1:0] xr_status;
  wire [              ALU_TAG_W-1:0] xr_tag;
  wire                               xc_valid;
  wire [           RFA_STATUS_W-1:0] xc_status;
  wire [            RFA_VALUE_W-1:0] xc_value;
  wire [              ALU_TAG_W-1:0] xc_tag;

  // COMPLETION
  wire                               cp_valid;
  wire [              RFA_TRK_W-1:0] cp_entry;
  wire [              RFA_RID_W-1:0] cp_rid;
  wire [              RFA_SEQ_W-1:0] cp_seq;
  wire [             RFA_POOL_W-1:0] cp_pool;
  wire [           RFA_STATUS_W-1:0] cp_status;
  wire [            RFA_VALUE_W-1:0] cp_value;
  wire [              CQ_FREE_W-1:0] rs_cq_free;
  wire                               rs_free_valid;
  wire [              RFA_TRK_W-1:0] rs_free_entry;

  // CAPTURE, CANCEL AND REPLAY
  wire                               rs_cap_valid;
  wire [              RFA_RID_W-1:0] rs_cap_rid;
  wire [              RFA_SEQ_W-1:0] rs_cap_seq;
  wire [             RFA_POOL_W-1:0] rs_cap_pool;
  wire [           RFA_STATUS_W-1:0] rs_cap_status;
  wire [            RFA_VALUE_W-1:0] rs_cap_value;
  wire                               dd_cap_ready;
  wire                               rs_cancel_valid;
  wire [              RFA_RID_W-1:0] rs_cancel_rid;
  wire [              RFA_SEQ_W-1:0] rs_cancel_seq;
  wire [             RFA_POOL_W-1:0] rs_cancel_pool;
  wire                               dd_rpl_valid;
  wire [              RFA_RID_W-1:0] dd_rpl_rid;
  wire [              RFA_SEQ_W-1:0] dd_rpl_seq;
  wire [           RFA_STATUS_W-1:0] dd_rpl_status;
  wire [            RFA_VALUE_W-1:0] dd_rpl_value;
  wire                               rs_rpl_ready;

  // IMMEDIATE RESPONSES
  wire                               ig_imm_valid;
  wire [              RFA_RID_W-1:0] ig_imm_rid;
  wire [              RFA_SEQ_W-1:0] ig_imm_seq;
  wire [           RFA_STATUS_W-1:0] ig_imm_status;
  wire                               rs_imm_ready;

  // MISSES
  wire                               tr_miss_valid;
  wire [             RFA_LINE_W-1:0] tr_miss_line;
  wire                               tr_miss_new;
  wire [            RFA_NUM_SET-1:0] ca_set_usable;
  wire                               co_mb_ok;
  wire                               ca_miss_ack;
  wire [              RFA_SET_W-1:0] ca_miss_set;
  wire [              RFA_WAY_W-1:0] ca_miss_way;
  wire                               ca_mb_alloc;
  wire [              RFA_SET_W-1:0] ca_mb_set;
  wire [              RFA_WAY_W-1:0] ca_mb_way;
  wire [             RFA_LINE_W-1:0] ca_mb_line;
  wire                               ca_vic_valid;
  wire [             RFA_LINE_W-1:0] ca_vic_line;

  // FILLS AND READ-OUTS
  wire                               co_fill_valid;
  wire [              RFA_SET_W-1:0] co_fill_set;
  wire [              RFA_WAY_W-1:0] co_fill_way;
  wire                               co_fill_beat;
  wire [             RFA_BEAT_W-1:0] co_fill_data;
  wire [          BEAT_POISON_W-1:0] co_fill_poison;
  wire                               ca_fill_ready;
  wire                               co_rdo_valid;
  wire [              RFA_SET_W-1:0] co_rdo_set;
  wire [              RFA_WAY_W-1:0] co_rdo_way;
  wire [             RDO_DEST_W-1:0] co_rdo_dest;
  wire                               co_rdo_lose;
  wire                               ca_rdo_ready;
  wire                               ca_rdo_data_valid;
  wire [             RDO_DEST_W-1:0] ca_rdo_dest;
  wire [       8*RFA_LINE_BYTES-1:0] ca_rdo_data;
  wire [           RFA_NUM_BANK-1:0] ca_rdo_poison;
  wire                               ca_rdo_dirty;

  // CACHE EVENTS AND MONITORS
  wire [              NUM_EVENT-1:0] ca_ev_valid;
  wire [    NUM_EVENT*RFA_SET_W-1:0] ca_ev_set;
  wire [    NUM_EVENT*RFA_WAY_W-1:0] ca_ev_way;
  wire                               ca_ev_lost_yield;
  wire [               NUM_HOLD-1:0] ca_hold_valid;
  wire [     NUM_HOLD*RFA_SET_W-1:0] ca_hold_set;
  wire [     NUM_HOLD*RFA_WAY_W-1:0] ca_hold_way;
  wire                               ca_mon_valid;
  wire [              RFA_RID_W-1:0] ca_mon_rid;
  wire [              RFA_SET_W-1:0] ca_mon_set;
  wire [              RFA_WAY_W-1:0] ca_mon_way;
  wire                               tr_chain_end_valid;
  wire [              RFA_SET_W-1:0] tr_chain_end_set;
  wire [              RFA_WAY_W-1:0] tr_chain_end_way;

  // SNOOPS, HOLDS AND YIELDS
  wire                               co_snp_valid;
  wire [             RFA_LINE_W-1:0] co_snp_line;
  wire [             SNP_KIND_W-1:0] ca_snp_kind;
  wire [              RFA_SET_W-1:0] ca_snp_set;
  wire [              RFA_WAY_W-1:0] ca_snp_way;
  wire                               tr_press_valid;
  wire [              RFA_SET_W-1:0] tr_press_set;
  wire [              RFA_WAY_W-1:0] tr_press_way;
  wire                               tr_rdo_wait;
  wire                               ca_yld_valid;
  wire [              RFA_SET_W-1:0] ca_yld_set;
  wire [              RFA_WAY_W-1:0] ca_yld_way;
  wire [             RFA_LINE_W-1:0] ca_yld_line;
  wire                               co_yld_ready;
  wire                               co_hold_valid;
  wire [              RFA_SET_W-1:0] co_hold_set;
  wire [              RFA_WAY_W-1:0] co_hold_way;
  wire                               tr_hold_done_valid;
  wire [              RFA_SET_W-1:0] tr_hold_done_set;
  wire [              RFA_WAY_W-1:0] tr_hold_done_way;

  // MISS TIMEOUTS
  wire                               co_tmo_valid;
  wire [              RFA_SET_W-1:0] co_tmo_set;
  wire [              RFA_WAY_W-1:0] co_tmo_way;
  wire                               co_tmo;
  wire                               tr_tret_valid;
  wire [              RFA_TRK_W-1:0] tr_tret_entry;
  wire [              RFA_RID_W-1:0] tr_tret_rid;
  wire [              RFA_SEQ_W-1:0] tr_tret_seq;
  wire [             RFA_POOL_W-1:0] tr_tret_pool;
  wire                               rs_tret_ready;

  // ERROR REPORTS
  wire                               ca_ce;
  wire                               ca_ue;
  wire [           BANK_COUNT_W-1:0] ca_ce_count;
  wire [           BANK_COUNT_W-1:0] ca_ue_count;
  wire [              GRAN_ID_W-1:0] ca_err_row;
  wire [        RFA_ROW_CHECK_W-1:0] ca_err_syndrome;
  wire                               tr_ce;
  wire                               tr_ue;
  wire [       RFA_OPND_CHECK_W-1:0] tr_err_syndrome;
  wire [              RFA_TRK_W-1:0] tr_err_row;
  wire [          NUM_POOL_COPY-1:0] dd_ce;
  wire [          NUM_POOL_COPY-1:0] dd_ue;
  wire [       RFA_POOL_CHECK_W-1:0] dd_syndrome0;
  wire [       RFA_POOL_CHECK_W-1:0] dd_syndrome1;
  wire [             RFA_POOL_W-1:0] dd_err_row;
  wire                               co_ce;
  wire                               co_ue;
  wire [         RFA_WB_CHECK_W-1:0] co_err_syndrome;
  wire [            WB_ROW_ID_W-1:0] co_err_row;
  wire                               sy_ce;
  wire                               sy_ue;
  wire [        RFA_BAR_CHECK_W-1:0] sy_err_syndrome;
  wire [              RFA_BAR_W-1:0] sy_err_row;
  wire                               ig_par_err;
  wire                               ig_prot_err;
  wire                               ig_ack_err;
  wire                               rs_retry_sent;
  wire                               rs_cap_count;
  wire                               co_home_err;
  wire                               co_home_err_chan;
  wire                               co_home_err_kind;
  wire [            HOME_TYPE_W-1:0] co_home_err_type;
  wire                               co_home_err_beat;
  wire [           RFA_SNP_ID_W-1:0] co_home_err_id;
  wire                               ca_qrt_valid;
  wire [              RFA_SET_W-1:0] ca_qrt_set;
  wire [              RFA_WAY_W-1:0] ca_qrt_way;
  wire [RFA_NUM_SET*RFA_NUM_WAY-1:0] er_quarantine;

  // CONFIGURATION
  wire                               cfg_scrub_en;
  wire [       SCRUB_INTERVAL_W-1:0] cfg_scrub_interval;
  wire [                NUM_IRQ-1:0] cfg_irq_enable;
  wire [         MISS_TIMEOUT_W-1:0] cfg_miss_timeout;
  wire [            SYNC_IDLE_W-1:0] cfg_sync_idle;
  wire                               cfg_bar_stage_valid;
  wire [              RFA_BAR_W-1:0] cfg_bar_stage_barrier;
  wire [               MEMBER_W-1:0] cfg_bar_stage_members;
  wire [                NUM_IRQ-1:0] rg_irq_clear;
  wire [              NUM_COUNT-1:0] rg_count_clear;
  wire                               rg_err_log_clear;
  wire                               rg_home_log_clear;

  // STATUS
  wire [                NUM_IRQ-1:0] er_irq_status;
  wire [        `RFA_APB_DATA_W-1:0] er_corr_count;
  wire [        `RFA_APB_DATA_W-1:0] er_uncorr_count;
  wire [        `RFA_APB_DATA_W-1:0] er_req_par_drops;
  wire [        `RFA_APB_DATA_W-1:0] er_prot_err_count;
  wire [        `RFA_APB_DATA_W-1:0] er_retry_count;
  wire [        `RFA_APB_DATA_W-1:0] er_completion_count;
  wire [        `RFA_APB_DATA_W-1:0] er_err_log;
  wire [              LOG_ROW_W-1:0] er_err_log_row;
  wire [             HOME_LOG_W-1:0] er_home_err_log;
  wire [     QUARANTINE_COUNT_W-1:0] er_quarantine_count;
  wire                               sy_walk_done;
  wire                               sy_stage_busy;

  // INGRESS
  rfa_ingress #(
      .ENABLE_FP(ENABLE_FP),
      .ENABLE_CAS128(ENABLE_CAS128),
      .ENABLE_SYNC(ENABLE_SYNC)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(s_req_valid),
      .s_req_flit(s_req_flit),
      .s_req_par(s_req_par),
      .s_req_credit(s_req_credit),
      .lk_valid(lk_valid),
      .lk_line(lk_line),
      .lk_admit(lk_admit),
      .lk_alloc(lk_alloc),
      .tr_alloc_ok(tr_alloc_ok),
      .tr_alloc_two_ok(tr_alloc_two_ok),
      .al_valid(al_valid),
      .al_rid(al_rid),
      .al_seq(al_seq),
      .al_opc(al_opc),
      .al_size(al_size),
      .al_addr(al_addr),
      .al_opnd(al_opnd),
      .al_pool(al_pool),
      .dq_valid(dq_valid),
      .dq_rid(dq_rid),
      .dq_seq(dq_seq),
      .dq_ack(dq_ack),
      .dd_class(dd_class),
      .dd_pool_ok(dd_pool_ok),
      .dd_pool_ok_taken(dd_pool_ok_taken),
      .dd_pool_idx(dd_pool_idx),
      .dd_ack_err(dd_ack_err),
      .dd_rpl_free(dd_rpl_free),
      .dq_commit_new(dq_commit_new),
      .dq_commit_replay(dq_commit_replay),
      .dq_commit_rid(dq_commit_rid),
      .dq_commit_seq(dq_commit_seq),
      .dq_commit_pool(dq_commit_pool),
      .sy_bar_ready(sy_bar_ready),
      .bo_valid(bo_valid),
      .bo_rid(bo_rid),
      .bo_seq(bo_seq),
      .bo_opc(bo_opc),
      .bo_opnd(bo_opnd),
      .bo_pool(bo_pool),
      .ig_imm_valid(ig_imm_valid),
      .ig_imm_rid(ig_imm_rid),
      .ig_imm_seq(ig_imm_seq),
      .ig_imm_status(ig_imm_status),
      .rs_imm_ready(rs_imm_ready),
      .ig_par_err(ig_par_err),
      .ig_prot_err(ig_prot_err),
      .ig_ack_err(ig_ack_err)
  );

  // DEDUPLICATION
  rfa_dedupe u_dedupe (
      .clk(clk),
      .rst_n(rst_n),
      .dq_valid(dq_valid),
      .dq_rid(dq_rid),
      .dq_seq(dq_seq),
      .dq_ack(dq_ack),
      .dd_class(dd_class),
      .dd_pool_ok(dd_pool_ok),
      .dd_pool_ok_taken(dd_pool_ok_taken),
      .dd_pool_idx(dd_pool_idx),
      .dd_ack_err(dd_ack_err),
      .dd_rpl_free(dd_rpl_free),
      .dq_commit_new(dq_commit_new),
      .dq_commit_replay(dq_commit_replay),
      .dq_commit_rid(dq_commit_rid),
      .dq_commit_seq(dq_commit_seq),
      .dq_commit_pool(dq_commit_pool),
      .rs_cap_valid(rs_cap_valid),
      .rs_cap_rid(rs_cap_rid),
      .rs_cap_seq(rs_cap_seq),
      .rs_cap_pool(rs_cap_pool),
      .rs_cap_status(rs_cap_status),
      .rs_cap_value(rs_cap_value),
      .dd_cap_ready(dd_cap_ready),
      .rs_cancel_valid(rs_cancel_valid),
      .rs_cancel_rid(rs_cancel_rid),
      .rs_cancel_seq(rs_cancel_seq),
      .rs_cancel_pool(rs_cancel_pool),
      .dd_rpl_valid(dd_rpl_valid),
      .dd_rpl_rid(dd_rpl_rid),
      .dd_rpl_seq(dd_rpl_seq),
      .dd_rpl_status(dd_rpl_status),
      .dd_rpl_value(dd_rpl_value),
      .rs_rpl_ready(rs_rpl_ready),
      .dd_ce(dd_ce),
      .dd_ue(dd_ue),
      .dd_syndrome0(dd_syndrome0),
      .dd_syndrome1(dd_syndrome1),
      .dd_err_row(dd_err_row)
  );

  // TRACKER
  rfa_tracker u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid(lk_valid),
      .lk_line(lk_line),
      .ca_lk_hit(ca_lk_hit),
      .ca_lk_set(ca_lk_set),
      .ca_lk_way(ca_lk_way),
      .ca_lk_state(ca_lk_state),
      .lk_admit(lk_admit),
      .tr_alloc_ok(tr_alloc_ok),
      .tr_alloc_two_ok(tr_alloc_two_ok),
      .al_valid(al_valid),
      .al_rid(al_rid),
      .al_seq(al_seq),
      .al_opc(al_opc),
      .al_size(al_size),
      .al_addr(al_addr),
      .al_opnd(al_opnd),
      .al_pool(al_pool),
      .ca_rd_ok(ca_rd_ok),
      .ca_wr_ok_int(ca_wr_ok_int),
      .ca_wr_ok_fp(ca_wr_ok_fp),
      .ca_cmp_ok_int(ca_cmp_ok_int),
      .ca_cmp_ok_fp(ca_cmp_ok_fp),
      .tr_claim_valid(tr_claim_valid),
      .tr_claim_entry(tr_claim_entry),
      .tr_claim_mask(tr_claim_mask),
      .tr_claim_fp(tr_claim_fp),
      .is_valid(is_valid),
      .is_entry(is_entry),
      .is_set(is_set),
      .is_way(is_way),
      .is_bank(is_bank),
      .is_skip_read(is_skip_read),
      .is_opc(is_opc),
      .is_size(is_size),
      .is_offset(is_offset),
      .is_rid(is_rid),
      .is_seq(is_seq),
      .is_pool(is_pool),
      .op_valid(op_valid),
      .op_opnd(op_opnd),
      .op_dbe(op_dbe),
      .rs_free_valid(rs_free_valid),
      .rs_free_entry(rs_free_entry),
      .tr_miss_valid(tr_miss_valid),
      .tr_miss_line(tr_miss_line),
      .tr_miss_new(tr_miss_new),
      .ca_set_usable(ca_set_usable),
      .ca_miss_ack(ca_miss_ack),
      .ca_miss_set(ca_miss_set),
      .ca_miss_way(ca_miss_way),
      .tr_press_valid(tr_press_valid),
      .tr_press_set(tr_press_set),
      .tr_press_way(tr_press_way),
      .co_rdo_set(co_rdo_set),
      .tr_rdo_wait(tr_rdo_wait),
      .ca_ev_valid(ca_ev_valid),
      .ca_ev_set(ca_ev_set),
      .ca_ev_way(ca_ev_way),
      .ca_ev_lost_yield(ca_ev_lost_yield),
      .tr_chain_end_valid(tr_chain_end_valid),
      .tr_chain_end_set(tr_chain_end_set),
      .tr_chain_end_way(tr_chain_end_way),
      .ca_hold_valid(ca_hold_valid),
      .ca_hold_set(ca_hold_set),
      .ca_hold_way(ca_hold_way),
      .co_hold_valid(co_hold_valid),
      .co_hold_set(co_hold_set),
      .co_hold_way(co_hold_way),
      .tr_hold_done_valid(tr_hold_done_valid),
      .tr_hold_done_set(tr_hold_done_set),
      .tr_hold_done_way(tr_hold_done_way),
      .co_tmo_valid(co_tmo_valid),
      .co_tmo_set(co_tmo_set),
      .co_tmo_way(co_tmo_way),
      .tr_tret_valid(tr_tret_valid),
      .tr_tret_entry(tr_tret_entry),
      .tr_tret_rid(tr_tret_rid),
      .tr_tret_seq(tr_tret_seq),
      .tr_tret_pool(tr_tret_pool),
      .rs_tret_ready(rs_tret_ready),
      .tr_ce(tr_ce),
      .tr_ue(tr_ue),
      .tr_err_syndrome(tr_err_syndrome),
      .tr_err_row(tr_err_row)
  );


  // CACHE
  rfa_cache u_cache (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid(lk_valid),
      .lk_line(lk_line),
      .lk_alloc(lk_alloc),
      .ca_lk_hit(ca_lk_hit),
      .ca_lk_set(ca_lk_set),
      .ca_lk_way(ca_lk_way),
      .ca_lk_state(ca_lk_state),
      .tr_chain_end_valid(tr_chain_end_valid),
      .tr_chain_end_set(tr_chain_end_set),
      .tr_chain_end_way(tr_chain_end_way),
      .co_snp_valid(co_snp_valid),
      .co_snp_line(co_snp_line),
      .ca_snp_kind(ca_snp_kind),
      .ca_snp_set(ca_snp_set),
      .ca_snp_way(ca_snp_way),
      .tr_miss_valid(tr_miss_valid),
      .tr_miss_line(tr_miss_line),
      .tr_miss_new(tr_miss_new),
      .co_mb_ok(co_mb_ok),
      .ca_miss_ack(ca_miss_ack),
      .ca_miss_set(ca_miss_set),
      .ca_miss_way(ca_miss_way),
      .ca_mb_alloc(ca_mb_alloc),
      .ca_mb_set(ca_mb_set),
      .ca_mb_way(ca_mb_way),
      .ca_mb_line(ca_mb_line),
      .ca_vic_valid(ca_vic_valid),
      .ca_vic_line(ca_vic_line),
      .ca_set_usable(ca_set_usable),
      .tr_press_valid(tr_press_valid),
      .tr_press_set(tr_press_set),
      .tr_press_way(tr_press_way),
      .tr_rdo_wait(tr_rdo_wait),
      .ca_yld_valid(ca_yld_valid),
      .ca_yld_set(ca_yld_set),
      .ca_yld_way(ca_yld_way),
      .ca_yld_line(ca_yld_line),
      .co_yld_ready(co_yld_ready),
      .er_quarantine(er_quarantine),
      .ca_qrt_valid(ca_qrt_valid),
      .ca_qrt_set(ca_qrt_set),
      .ca_qrt_way(ca_qrt_way),
      .ca_hold_valid(ca_hold_valid),
      .ca_hold_set(ca_hold_set),
      .ca_hold_way(ca_hold_way),
      .ca_rd_ok(ca_rd_ok),
      .ca_wr_ok_int(ca_wr_ok_int),
      .ca_wr_ok_fp(ca_wr_ok_fp),
      .ca_cmp_ok_int(ca_cmp_ok_int),
      .ca_cmp_ok_fp(ca_cmp_ok_fp),
      .tr_claim_valid(tr_claim_valid),
      .tr_claim_mask(tr_claim_mask),
      .tr_claim_fp(tr_claim_fp),
      .is_valid(is_valid),
      .is_entry(is_entry),
      .is_set(is_set),
      .is_way(is_way),
      .is_bank(is_bank),
      .is_skip_read(is_skip_read),
      .is_opc(is_opc),
      .is_size(is_size),
      .is_offset(is_offset),
      .is_rid(is_rid),
      .is_seq(is_seq),
      .is_pool(is_pool),
      .op_valid(op_valid),
      .op_opnd(op_opnd),
      .op_dbe(op_dbe),
      .ax_valid(ax_valid),
      .ax_opc(ax_opc),
      .ax_size(ax_size),
      .ax_offset(ax_offset),
      .ax_gran(ax_gran),
      .ax_old_data(ax_old_data),
      .ax_old_poison(ax_old_poison),
      .ax_opnd(ax_opnd),
      .ax_opnd_dbe(ax_opnd_dbe),
      .ax_tag(ax_tag),
      .xr_valid(xr_valid),
      .xr_gran(xr_gran),
      .xr_wr_en(xr_wr_en),
      .xr_row(xr_row),
      .xr_row_poison(xr_row_poison),
      .xr_status(xr_status),
      .xr_tag(xr_tag),
      .xc_valid(xc_valid),
      .xc_status(xc_status),
      .xc_value(xc_value),
      .xc_tag(xc_tag),
      .cp_valid(cp_valid),
      .cp_entry(cp_entry),
      .cp_rid(cp_rid),
      .cp_seq(cp_seq),
      .cp_pool(cp_pool),
      .cp_status(cp_status),
      .cp_value(cp_value),
      .rs_cq_free(rs_cq_free),
      .co_fill_valid(co_fill_valid),
      .co_fill_set(co_fill_set),
      .co_fill_way(co_fill_way),
      .co_fill_beat(co_fill_beat),
      .co_fill_data(co_fill_data),
      .co_fill_poison(co_fill_poison),
      .ca_fill_ready(ca_fill_ready),
      .co_rdo_valid(co_rdo_valid),
      .co_rdo_set(co_rdo_set),
      .co_rdo_way(co_rdo_way),
      .co_rdo_dest(co_rdo_dest),
      .co_rdo_lose(co_rdo_lose),
      .ca_rdo_ready(ca_rdo_ready),
      .ca_rdo_data_valid(ca_rdo_data_valid),
      .ca_rdo_dest(ca_rdo_dest),
      .ca_rdo_data(ca_rdo_data),
      .ca_rdo_poison(ca_rdo_poison),
      .ca_rdo_dirty(ca_rdo_dirty),
      .ca_ev_valid(ca_ev_valid),
      .ca_ev_set(ca_ev_set),
      .ca_ev_way(ca_ev_way),
      .ca_ev_lost_yield(ca_ev_lost_yield),
      .ca_mon_valid(ca_mon_valid),
      .ca_mon_rid(ca_mon_rid),
      .ca_mon_set(ca_mon_set),
      .ca_mon_way(ca_mon_way),
      .ca_ce(ca_ce),
      .ca_ue(ca_ue),
      .ca_ce_count(ca_ce_count),
      .ca_ue_count(ca_ue_count),
      .ca_err_row(ca_err_row),
      .ca_err_syndrome(ca_err_syndrome),
      .cfg_scrub_en(cfg_scrub_en),
      .cfg_scrub_interval(cfg_scrub_interval)
  );

  // ALU
  rfa_alu #(
      .ENABLE_FP(ENABLE_FP),
      .ENABLE_CAS128(ENABLE_CAS128)
  ) u_alu (
      .clk(clk),
      .rst_n(rst_n),
      .ax_valid(ax_valid),
      .ax_opc(ax_opc),
      .ax_size(ax_size),
      .ax_offset(ax_offset),
      .ax_gran(ax_gran),
      .ax_old_data(ax_old_data),
      .ax_old_poison(ax_old_poison),
      .ax_opnd(ax_opnd),
      .ax_opnd_dbe(ax_opnd_dbe),
      .ax_tag(ax_tag),
      .xr_valid(xr_valid),
      .xr_gran(xr_gran),
      .xr_wr_en(xr_wr_en),
      .xr_row(xr_row),
      .xr_row_poison(xr_row_poison),
      .xr_status(xr_status),
      .xr_tag(xr_tag),
      .xc_valid(xc_valid),
      .xc_status(xc_status),
      .xc_value(xc_value),
      .xc_tag(xc_tag)
  );

  // COHERENCE AGENT
  rfa_coh #(
      .HREQ_CREDITS  (HREQ_CREDITS),
      .SNPRSP_CREDITS(SNPRSP_CREDITS)
  ) u_coh (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_miss_timeout(cfg_miss_timeout),
      .m_hreq_valid(m_hreq_valid),
      .m_hreq_flit(m_hreq_flit),
      .m_hreq_par(m_hreq_par),
      .m_hreq_credit(m_hreq_credit),
      .s_hgnt_valid(s_hgnt_valid),
      .s_hgnt_flit(s_hgnt_flit),
      .s_hgnt_par(s_hgnt_par),
      .s_hgnt_credit(s_hgnt_credit),
      .s_snp_valid(s_snp_valid),
      .s_snp_flit(s_snp_flit),
      .s_snp_par(s_snp_par),
      .s_snp_credit(s_snp_credit),
      .m_snprsp_valid(m_snprsp_valid),
      .m_snprsp_flit(m_snprsp_flit),
      .m_snprsp_par(m_snprsp_par),
      .m_snprsp_credit(m_snprsp_credit),
      .tr_miss_line(tr_miss_line),
      .co_mb_ok(co_mb_ok),
      .ca_mb_alloc(ca_mb_alloc),
      .ca_mb_set(ca_mb_set),
      .ca_mb_way(ca_mb_way),
      .ca_mb_line(ca_mb_line),
      .ca_vic_valid(ca_vic_valid),
      .ca_vic_line(ca_vic_line),
      .co_fill_valid(co_fill_valid),
      .co_fill_set(co_fill_set),
      .co_fill_way(co_fill_way),
      .co_fill_beat(co_fill_beat),
      .co_fill_data(co_fill_data),
      .co_fill_poison(co_fill_poison),
      .ca_fill_ready(ca_fill_ready),
      .co_rdo_valid(co_rdo_valid),
      .co_rdo_set(co_rdo_set),
      .co_rdo_way(co_rdo_way),
      .co_rdo_dest(co_rdo_dest),
      .co_rdo_lose(co_rdo_lose),
      .ca_rdo_ready(ca_rdo_ready),
      .ca_rdo_data_valid(ca_rdo_data_valid),
      .ca_rdo_dest(ca_rdo_dest),
      .ca_rdo_data(ca_rdo_data),
      .ca_rdo_poison(ca_rdo_poison),
      .ca_rdo_dirty(ca_rdo_dirty),
      .co_snp_valid(co_snp_valid),
      .co_snp_line(co_snp_line),
      .ca_snp_kind(ca_snp_kind),
      .ca_snp_set(ca_snp_set),
      .ca_snp_way(ca_snp_way),
      .ca_yld_valid(ca_yld_valid),
      .ca_yld_set(ca_yld_set),
      .ca_yld_way(ca_yld_way),
      .ca_yld_line(ca_yld_line),
      .co_yld_ready(co_yld_ready),
      .co_hold_valid(co_hold_valid),
      .co_hold_set(co_hold_set),
      .co_hold_way(co_hold_way),
      .tr_hold_done_valid(tr_hold_done_valid),
      .tr_hold_done_set(tr_hold_done_set),
      .tr_hold_done_way(tr_hold_done_way),
      .co_tmo_valid(co_tmo_valid),
      .co_tmo_set(co_tmo_set),
      .co_tmo_way(co_tmo_way),
      .co_tmo(co_tmo),
      .co_home_err(co_home_err),
      .co_home_err_chan(co_home_err_chan),
      .co_home_err_kind(co_home_err_kind),
      .co_home_err_type(co_home_err_type),
      .co_home_err_beat(co_home_err_beat),
      .co_home_err_id(co_home_err_id),
      .co_ce(co_ce),
      .co_ue(co_ue),
      .co_err_syndrome(co_err_syndrome),
      .co_err_row(co_err_row)
  );

  // SYNCHRONIZATION
  generate
    if (ENABLE_SYNC != 0) begin : gen_sync
      rfa_sync #(
          .EVT_CREDITS(EVT_CREDITS)
      ) u_sync (
          .clk(clk),
          .rst_n(rst_n),
          .sy_bar_ready(sy_bar_ready),
          .bo_valid(bo_valid),
          .bo_rid(bo_rid),
          .bo_seq(bo_seq),
          .bo_opc(bo_opc),
          .bo_opnd(bo_opnd),
          .bo_pool(bo_pool),
          .sy_cp_valid(sy_cp_valid),
          .sy_cp_rid(sy_cp_rid),
          .sy_cp_seq(sy_cp_seq),
          .sy_cp_pool(sy_cp_pool),
          .sy_cp_status(sy_cp_status),
          .sy_cp_value(sy_cp_value),
          .rs_sy_cp_ready(rs_sy_cp_ready),
          .cfg_bar_stage_valid(cfg_bar_stage_valid),
          .cfg_bar_stage_barrier(cfg_bar_stage_barrier),
          .cfg_bar_stage_members(cfg_bar_stage_members),
          .sy_walk_done(sy_walk_done),
          .sy_stage_busy(sy_stage_busy),
          .ca_mon_valid(ca_mon_valid),
          .ca_mon_rid(ca_mon_rid),
          .ca_mon_set(ca_mon_set),
          .ca_mon_way(ca_mon_way),
          .ca_ev_valid(ca_ev_valid),
          .ca_ev_set(ca_ev_set),
          .ca_ev_way(ca_ev_way),
          .cfg_sync_idle(cfg_sync_idle),
          .m_evt_valid(m_evt_valid),
          .m_evt_flit(m_evt_flit),
          .m_evt_par(m_evt_par),
          .m_evt_credit(m_evt_credit),
          .sy_ce(sy_ce),
          .sy_ue(sy_ue),
          .sy_err_syndrome(sy_err_syndrome),
          .sy_err_row(sy_err_row)
      );
    end else begin : gen_no_sync
      // Barrier operations are PROTOCOL_ERROR in this build, so ingress never asks
      // for the barrier table and the event link stays idle.
      assign sy_bar_ready    = 1'b0;
      assign sy_cp_valid     = 1'b0;
      assign sy_cp_rid       = {RFA_RID_W{1'b0}};
      assign sy_cp_seq       = {RFA_SEQ_W{1'b0}};
      assign sy_cp_pool      = {RFA_POOL_W{1'b0}};
      assign sy_cp_status    = RFA_ST_OK;
      assign sy_cp_value     = {RFA_VALUE_W{1'b0}};
      assign sy_walk_done    = 1'b0;
      assign sy_stage_busy   = 1'b0;
      assign m_evt_valid     = 1'b0;
      assign m_evt_flit      = {RFA_EVT_W{1'b0}};
      assign m_evt_par       = {RFA_EVT_PAR_W{1'b0}};
      assign sy_ce           = 1'b0;
      assign sy_ue           = 1'b0;
      assign sy_err_syndrome = {RFA_BAR_CHECK_W{1'b0}};
      assign sy_err_row      = {RFA_BAR_W{1'b0}};

      wire unused_sync_inputs = &{
        1'b0,
        m_evt_credit,
        bo_valid,
        bo_rid,
        bo_seq,
        bo_opc,
        bo_opnd,
        bo_pool,
        rs_sy_cp_ready,
        ca_mon_valid,
        ca_mon_rid,
        ca_mon_set,
        ca_mon_way,
        cfg_bar_stage_valid,
        cfg_bar_stage_barrier,
        cfg_bar_stage_members
      };
    end
  endgenerate

  // RESPONSES
  rfa_resp #(
      .RSP_CREDITS(RSP_CREDITS)
  ) u_resp (
      .clk(clk),
      .rst_n(rst_n),
      .cp_valid(cp_valid),
      .cp_entry(cp_entry),
      .cp_rid(cp_rid),
      .cp_seq(cp_seq),
      .cp_pool(cp_pool),
      .cp_status(cp_status),
      .cp_value(cp_value),
      .rs_cq_free(rs_cq_free),
      .sy_cp_valid(sy_cp_valid),
      .sy_cp_rid(sy_cp_rid),
      .sy_cp_seq(sy_cp_seq),
      .sy_cp_pool(sy_cp_pool),
      .sy_cp_status(sy_cp_status),
      .sy_cp_value(sy_cp_value),
      .rs_sy_cp_ready(rs_sy_cp_ready),
      .tr_tret_valid(tr_tret_valid),
      .tr_tret_entry(tr_tret_entry),
      .tr_tret_rid(tr_tret_rid),
      .tr_tret_seq(tr_tret_seq),
      .tr_tret_pool(tr_tret_pool),
      .rs_tret_ready(rs_tret_ready),
      .dd_rpl_valid(dd_rpl_valid),
      .dd_rpl_rid(dd_rpl_rid),
      .dd_rpl_seq(dd_rpl_seq),
      .dd_rpl_status(dd_rpl_status),
      .dd_rpl_value(dd_rpl_value),
      .rs_rpl_ready(rs_rpl_ready),
      .ig_imm_valid(ig_imm_valid),
      .ig_imm_rid(ig_imm_rid),
      .ig_imm_seq(ig_imm_seq),
      .ig_imm_status(ig_imm_status),
      .rs_imm_ready(rs_imm_ready),
      .rs_cap_valid(rs_cap_valid),
      .rs_cap_rid(rs_cap_rid),
      .rs_cap_seq(rs_cap_seq),
      .rs_cap_pool(rs_cap_pool),
      .rs_cap_status(rs_cap_status),
      .rs_cap_value(rs_cap_value),
      .dd_cap_ready(dd_cap_ready),
      .rs_cancel_valid(rs_cancel_valid),
      .rs_cancel_rid(rs_cancel_rid),
      .rs_cancel_seq(rs_cancel_seq),
      .rs_cancel_pool(rs_cancel_pool),
      .rs_free_valid(rs_free_valid),
      .rs_free_entry(rs_free_entry),
      .cfg_sync_idle(cfg_sync_idle),
      .rs_retry_sent(rs_retry_sent),
      .rs_cap_count(rs_cap_count),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_flit(m_rsp_flit),
      .m_rsp_par(m_rsp_par),
      .m_rsp_credit(m_rsp_credit)
  );

  // ERRORS
  rfa_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .ca_ce(ca_ce),
      .ca_ue(ca_ue),
      .ca_ce_count(ca_ce_count),
      .ca_ue_count(ca_ue_count),
      .ca_err_row(ca_err_row),
      .ca_err_syndrome(ca_err_syndrome),
      .tr_ce(tr_ce),
      .tr_ue(tr_ue),
      .tr_err_syndrome(tr_err_syndrome),
      .tr_err_row(tr_err_row),
      .dd_ce(dd_ce),
      .dd_ue(dd_ue),
      .dd_syndrome0(dd_syndrome0),
      .dd_syndrome1(dd_syndrome1),
      .dd_err_row(dd_err_row),
      .co_ce(co_ce),
      .co_ue(co_ue),
      .co_err_syndrome(co_err_syndrome),
      .co_err_row(co_err_row),
      .sy_ce(sy_ce),
      .sy_ue(sy_ue),
      .sy_err_syndrome(sy_err_syndrome),
      .sy_err_row(sy_err_row),
      .ig_par_err(ig_par_err),
      .ig_prot_err(ig_prot_err),
      .ig_ack_err(ig_ack_err),
      .rs_retry_sent(rs_retry_sent),
      .rs_cap_count(rs_cap_count),
      .co_home_err(co_home_err),
      .co_home_err_chan(co_home_err_chan),
      .co_home_err_kind(co_home_err_kind),
      .co_home_err_type(co_home_err_type),
      .co_home_err_beat(co_home_err_beat),
      .co_home_err_id(co_home_err_id),
      .co_tmo(co_tmo),
      .ca_qrt_valid(ca_qrt_valid),
      .ca_qrt_set(ca_qrt_set),
      .ca_qrt_way(ca_qrt_way),
      .er_quarantine(er_quarantine),
      .cfg_irq_enable(cfg_irq_enable),
      .rg_irq_clear(rg_irq_clear),
      .rg_count_clear(rg_count_clear),
      .rg_err_log_clear(rg_err_log_clear),
      .rg_home_log_clear(rg_home_log_clear),
      .er_irq_status(er_irq_status),
      .er_corr_count(er_corr_count),
      .er_uncorr_count(er_uncorr_count),
      .er_req_par_drops(er_req_par_drops),
      .er_prot_err_count(er_prot_err_count),
      .er_retry_count(er_retry_count),
      .er_completion_count(er_completion_count),
      .er_err_log(er_err_log),
      .er_err_log_row(er_err_log_row),
      .er_home_err_log(er_home_err_log),
      .er_quarantine_count(er_quarantine_count),
      .irq(irq)
  );

  // REGISTERS
  rfa_regs #(
      .ENABLE_FP(ENABLE_FP),
      .ENABLE_CAS128(ENABLE_CAS128),
      .ENABLE_SYNC(ENABLE_SYNC)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .cfg_scrub_en(cfg_scrub_en),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_irq_enable(cfg_irq_enable),
      .cfg_miss_timeout(cfg_miss_timeout),
      .cfg_sync_idle(cfg_sync_idle),
      .cfg_bar_stage_valid(cfg_bar_stage_valid),
      .cfg_bar_stage_barrier(cfg_bar_stage_barrier),
      .cfg_bar_stage_members(cfg_bar_stage_members),
      .rg_irq_clear(rg_irq_clear),
      .rg_count_clear(rg_count_clear),
      .rg_err_log_clear(rg_err_log_clear),
      .rg_home_log_clear(rg_home_log_clear),
      .er_irq_status(er_irq_status),
      .er_corr_count(er_corr_count),
      .er_uncorr_count(er_uncorr_count),
      .er_req_par_drops(er_req_par_drops),
      .er_prot_err_count(er_prot_err_count),
      .er_retry_count(er_retry_count),
      .er_completion_count(er_completion_count),
      .er_err_log(er_err_log),
      .er_err_log_row(er_err_log_row),
      .er_home_err_log(er_home_err_log),
      .er_quarantine_count(er_quarantine_count),
      .sy_walk_done(sy_walk_done),
      .sy_stage_busy(sy_stage_busy)
  );

endmodule
