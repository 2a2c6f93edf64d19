// Shared localparams for every rfa_ module, included inside the module body.

`include "rfa_widths.vh"

// SIZES
localparam integer RFA_RID_W = `RFA_RID_W;
localparam integer RFA_NUM_RID = `RFA_NUM_RID;
localparam integer RFA_SEQ_W = `RFA_SEQ_W;
localparam integer RFA_OPC_W = `RFA_OPC_W;
localparam integer RFA_SIZE_W = `RFA_SIZE_W;
localparam integer RFA_ADDR_W = `RFA_ADDR_W;
localparam integer RFA_LINE_W = `RFA_LINE_W;
localparam integer RFA_OPND_W = `RFA_OPND_W;
localparam integer RFA_VALUE_W = `RFA_VALUE_W;
localparam integer RFA_STATUS_W = `RFA_STATUS_W;
localparam integer RFA_LINE_BYTES = `RFA_LINE_BYTES;
localparam integer RFA_BEAT_W = `RFA_BEAT_W;
localparam integer RFA_GRAN_W = `RFA_GRAN_W;
localparam integer RFA_NUM_BANK = `RFA_NUM_BANK;
localparam integer RFA_BANK_W = `RFA_BANK_W;
localparam integer RFA_NUM_SET = `RFA_NUM_SET;
localparam integer RFA_SET_W = `RFA_SET_W;
localparam integer RFA_NUM_WAY = `RFA_NUM_WAY;
localparam integer RFA_WAY_W = `RFA_WAY_W;
localparam integer RFA_TAG_W = `RFA_TAG_W;
localparam integer RFA_ROW_W = `RFA_ROW_W;
localparam integer RFA_NUM_TRK = `RFA_NUM_TRK;
localparam integer RFA_TRK_W = `RFA_TRK_W;
localparam integer RFA_NUM_POOL = `RFA_NUM_POOL;
localparam integer RFA_POOL_W = `RFA_POOL_W;
localparam integer RFA_POOL_RESERVE = `RFA_POOL_RESERVE;
localparam integer RFA_WINDOW = `RFA_WINDOW;
localparam integer RFA_SLOT_W = `RFA_SLOT_W;
localparam integer RFA_NUM_MB = `RFA_NUM_MB;
localparam integer RFA_MB_W = `RFA_MB_W;
localparam integer RFA_NUM_SNP_SLOT = `RFA_NUM_SNP_SLOT;
localparam integer RFA_SNP_ID_W = `RFA_SNP_ID_W;
localparam integer RFA_HOLD_OPS = `RFA_HOLD_OPS;
localparam integer RFA_NUM_BAR = `RFA_NUM_BAR;
localparam integer RFA_BAR_W = `RFA_BAR_W;
localparam integer RFA_GEN_W = `RFA_GEN_W;
localparam integer RFA_CNT_W = `RFA_CNT_W;

// UNIT SIZES
localparam integer RFA_WAY_STATE_W = `RFA_WAY_STATE_W;
localparam integer RFA_SNOOP_KIND_W = `RFA_SNOOP_KIND_W;
localparam integer RFA_DQ_CLASS_W = `RFA_DQ_CLASS_W;
localparam integer RFA_REPLAY_DEPTH = `RFA_REPLAY_DEPTH;
localparam integer RFA_RPL_FREE_W = `RFA_RPL_FREE_W;
localparam integer RFA_IMM_DEPTH = `RFA_IMM_DEPTH;
localparam integer RFA_HOME_TYPE_W = `RFA_HOME_TYPE_W;
localparam integer RFA_ALU_TAG_W = `RFA_ALU_TAG_W;
localparam integer RFA_NUM_OP_GRAN = `RFA_NUM_OP_GRAN;
localparam integer RFA_NUM_EVENT = `RFA_NUM_EVENT;
localparam integer RFA_NUM_HOLD = `RFA_NUM_HOLD;
localparam integer RFA_NUM_POOL_COPY = `RFA_NUM_POOL_COPY;
localparam integer RFA_NUM_IRQ = `RFA_NUM_IRQ;
localparam integer RFA_NUM_COUNT = `RFA_NUM_COUNT;
localparam integer RFA_LOG_ROW_W = `RFA_LOG_ROW_W;
localparam integer RFA_HOME_LOG_W = `RFA_HOME_LOG_W;
localparam integer RFA_SCRUB_INTERVAL_W = `RFA_SCRUB_INTERVAL_W;
localparam integer RFA_MISS_TIMEOUT_W = `RFA_MISS_TIMEOUT_W;
localparam integer RFA_SYNC_IDLE_W = `RFA_SYNC_IDLE_W;

// OPCODES
localparam [4:0] RFA_OP_ADD = 5'd0;
localparam [4:0] RFA_OP_AND = 5'd1;
localparam [4:0] RFA_OP_OR = 5'd2;
localparam [4:0] RFA_OP_XOR = 5'd3;
localparam [4:0] RFA_OP_SMIN = 5'd4;
localparam [4:0] RFA_OP_SMAX = 5'd5;
localparam [4:0] RFA_OP_UMIN = 5'd6;
localparam [4:0] RFA_OP_UMAX = 5'd7;
localparam [4:0] RFA_OP_SWAP = 5'd8;
localparam [4:0] RFA_OP_CAS = 5'd9;
localparam [4:0] RFA_OP_LOAD = 5'd10;
localparam [4:0] RFA_OP_FADD = 5'd11;
localparam [4:0] RFA_OP_CAS128 = 5'd12;
localparam [4:0] RFA_OP_MON_ARM = 5'd13;
localparam [4:0] RFA_OP_BAR_ARRIVE = 5'd14;
localparam [4:0] RFA_OP_BAR_QUERY = 5'd15;
localparam [4:0] RFA_OP_ACK = 5'd16;
localparam [4:0] RFA_OP_SYNC = 5'd17;  // credit sync, takes no credit

// OPERAND SIZES
localparam [1:0] RFA_SIZE_32 = 2'd0;
localparam [1:0] RFA_SIZE_64 = 2'd1;
localparam [1:0] RFA_SIZE_128 = 2'd2;

// RESPONSE STATUS
localparam [2:0] RFA_ST_OK = 3'd0;
localparam [2:0] RFA_ST_CMP_FAIL = 3'd1;
localparam [2:0] RFA_ST_POISONED = 3'd2;
localparam [2:0] RFA_ST_RETRY = 3'd3;
localparam [2:0] RFA_ST_PROT_ERR = 3'd4;
localparam [2:0] RFA_ST_SYNC = 3'd7;  // credit sync, takes no credit

// S_REQ FLIT
localparam integer RFA_REQ_RID_LSB = 0;
localparam integer RFA_REQ_SEQ_LSB = 7;
localparam integer RFA_REQ_ACK_LSB = 15;
localparam integer RFA_REQ_OPC_LSB = 23;
localparam integer RFA_REQ_SIZE_LSB = 28;
localparam integer RFA_REQ_ADDR_LSB = 30;
localparam integer RFA_REQ_OPND_LSB = 82;
localparam integer RFA_REQ_W = `RFA_REQ_W;
localparam integer RFA_REQ_PAR_W = `RFA_REQ_PAR_W;

// M_RSP FLIT
localparam integer RFA_RSP_RID_LSB = 0;
localparam integer RFA_RSP_SEQ_LSB = 7;
localparam integer RFA_RSP_STATUS_LSB = 15;
localparam integer RFA_RSP_VALUE_LSB = 18;
localparam integer RFA_RSP_W = `RFA_RSP_W;
localparam integer RFA_RSP_PAR_W = `RFA_RSP_PAR_W;

// M_EVT FLIT
localparam integer RFA_EVT_KIND_LSB = 0;
localparam integer RFA_EVT_RID_LSB = 2;
localparam integer RFA_EVT_BAR_LSB = 9;
localparam integer RFA_EVT_GEN_LSB = 17;
localparam integer RFA_EVT_W = `RFA_EVT_W;
localparam integer RFA_EVT_PAR_W = `RFA_EVT_PAR_W;
localparam [1:0] RFA_EVT_WAKE = 2'd0;
localparam [1:0] RFA_EVT_RELEASE = 2'd1;
localparam [1:0] RFA_EVT_SYNC = 2'd2;  // count in the generation field

// M_HREQ FLIT
localparam integer RFA_HREQ_TYPE_LSB = 0;
localparam integer RFA_HREQ_TAG_LSB = 2;
localparam integer RFA_HREQ_LINE_LSB = 6;
localparam integer RFA_HREQ_CREDIT_LSB = 52;
localparam integer RFA_HREQ_DIRTY_LSB = 53;
localparam integer RFA_HREQ_BEAT_LSB = 54;
localparam integer RFA_HREQ_DATA_LSB = 55;
localparam integer RFA_HREQ_POISON_LSB = 311;
localparam integer RFA_HREQ_W = `RFA_HREQ_W;
localparam integer RFA_HREQ_PAR_W = `RFA_HREQ_PAR_W;
localparam [1:0] RFA_HREQ_ACQUIRE = 2'd0;
localparam [1:0] RFA_HREQ_WRITEBACK = 2'd1;

// S_HGNT FLIT
localparam integer RFA_HGNT_TYPE_LSB = 0;
localparam integer RFA_HGNT_TAG_LSB = 2;
localparam integer RFA_HGNT_BEAT_LSB = 6;
localparam integer RFA_HGNT_DATA_LSB = 7;
localparam integer RFA_HGNT_POISON_LSB = 263;
localparam integer RFA_HGNT_W = `RFA_HGNT_W;
localparam integer RFA_HGNT_PAR_W = `RFA_HGNT_PAR_W;
localparam [1:0] RFA_HGNT_GRANT = 2'd0;
localparam [1:0] RFA_HGNT_RETRY = 2'd1;
localparam [1:0] RFA_HGNT_CREDIT = 2'd2;
localparam [1:0] RFA_HGNT_WB_ACK = 2'd3;

// S_SNP FLIT
localparam integer RFA_SNP_TYPE_LSB = 0;
localparam integer RFA_SNP_ID_LSB = 1;
localparam integer RFA_SNP_LINE_LSB = 9;
localparam integer RFA_SNP_W = `RFA_SNP_W;
localparam integer RFA_SNP_PAR_W = `RFA_SNP_PAR_W;
localparam RFA_SNP_CLEAN_INV = 1'b0;
localparam RFA_SNP_INV_RET_DIRTY = 1'b1;

// M_SNPRSP FLIT
localparam integer RFA_SNPRSP_ID_LSB = 0;
localparam integer RFA_SNPRSP_DATA_FLAG_LSB = 8;
localparam integer RFA_SNPRSP_BEAT_LSB = 9;
localparam integer RFA_SNPRSP_DIRTY_LSB = 10;
localparam integer RFA_SNPRSP_DATA_LSB = 11;
localparam integer RFA_SNPRSP_POISON_LSB = 267;
localparam integer RFA_SNPRSP_W = `RFA_SNPRSP_W;
localparam integer RFA_SNPRSP_PAR_W = `RFA_SNPRSP_PAR_W;

// LINK CREDITS AT RESET
localparam integer RFA_REQ_CREDITS = `RFA_REQ_CREDITS;
localparam integer RFA_HGNT_CREDITS = `RFA_HGNT_CREDITS;
localparam integer RFA_SNP_CREDITS = `RFA_SNP_CREDITS;
localparam integer RFA_RSP_CREDITS = `RFA_RSP_CREDITS;
localparam integer RFA_EVT_CREDITS = `RFA_EVT_CREDITS;
localparam integer RFA_HREQ_CREDITS = `RFA_HREQ_CREDITS;
localparam integer RFA_SNPRSP_CREDITS = `RFA_SNPRSP_CREDITS;

// SECDED WORDS
localparam integer RFA_ROW_DATA_W = `RFA_ROW_DATA_W;
localparam integer RFA_ROW_CHECK_W = `RFA_ROW_CHECK_W;
localparam integer RFA_OPND_CHECK_W = `RFA_OPND_CHECK_W;
localparam integer RFA_POOL_DATA_W = `RFA_POOL_DATA_W;
localparam integer RFA_POOL_CHECK_W = `RFA_POOL_CHECK_W;
localparam integer RFA_WB_DATA_W = `RFA_WB_DATA_W;
localparam integer RFA_WB_CHECK_W = `RFA_WB_CHECK_W;
localparam integer RFA_BAR_DATA_W = `RFA_BAR_DATA_W;
localparam integer RFA_BAR_CHECK_W = `RFA_BAR_CHECK_W;

// WAY STATES
localparam [2:0] RFA_WS_INV = 3'd0;
localparam [2:0] RFA_WS_PEND = 3'd1;
localparam [2:0] RFA_WS_VALID = 3'd2;
localparam [2:0] RFA_WS_HELD = 3'd3;
localparam [2:0] RFA_WS_SNOOPED = 3'd4;
localparam [2:0] RFA_WS_REACQ = 3'd5;

// SNOOP MATCH KINDS
localparam [2:0] RFA_SK_MISS = 3'd0;
localparam [2:0] RFA_SK_IDLE = 3'd1;
localparam [2:0] RFA_SK_CHAIN = 3'd2;
localparam [2:0] RFA_SK_PEND = 3'd3;
localparam [2:0] RFA_SK_GONE = 3'd4;

// DEDUPE CLASSES
localparam [1:0] RFA_DQ_NEW = 2'd0;
localparam [1:0] RFA_DQ_MERGE = 2'd1;
localparam [1:0] RFA_DQ_REPLAY = 2'd2;
localparam [1:0] RFA_DQ_OUTSIDE = 2'd3;
