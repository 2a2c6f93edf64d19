class D:
    # FLIT WIDTHS AND PARITY (Link layer, Parity)
    REQ_W = 338
    REQ_PAR_W = 11
    RSP_W = 146
    RSP_PAR_W = 5
    EVT_W = 25
    EVT_PAR_W = 1
    HREQ_W = 315
    HREQ_PAR_W = 10
    HGNT_W = 267
    HGNT_PAR_W = 9
    SNP_W = 55
    SNP_PAR_W = 2
    SNPRSP_W = 271
    SNPRSP_PAR_W = 9

    # S_REQ FIELDS
    REQ_RID_LSB = 0
    REQ_SEQ_LSB = 7
    REQ_ACK_LSB = 15
    REQ_OPC_LSB = 23
    REQ_SIZE_LSB = 28
    REQ_ADDR_LSB = 30
    REQ_OPND_LSB = 82

    # M_RSP FIELDS
    RSP_RID_LSB = 0
    RSP_SEQ_LSB = 7
    RSP_STATUS_LSB = 15
    RSP_VALUE_LSB = 18

    # M_EVT FIELDS
    EVT_KIND_LSB = 0
    EVT_RID_LSB = 2
    EVT_BAR_LSB = 9
    EVT_GEN_LSB = 17

    # M_HREQ FIELDS
    HREQ_TYPE_LSB = 0
    HREQ_TAG_LSB = 2
    HREQ_LINE_LSB = 6
    HREQ_CREDIT_LSB = 52
    HREQ_DIRTY_LSB = 53
    HREQ_BEAT_LSB = 54
    HREQ_DATA_LSB = 55
    HREQ_POISON_LSB = 311

    # S_HGNT FIELDS
    HGNT_TYPE_LSB = 0
    HGNT_TAG_LSB = 2
    HGNT_BEAT_LSB = 6
    HGNT_DATA_LSB = 7
    HGNT_POISON_LSB = 263

    # S_SNP FIELDS
    SNP_TYPE_LSB = 0
    SNP_ID_LSB = 1
    SNP_LINE_LSB = 9

    # M_SNPRSP FIELDS
    SNPRSP_ID_LSB = 0
    SNPRSP_DATA_FLAG_LSB = 8
    SNPRSP_BEAT_LSB = 9
    SNPRSP_DIRTY_LSB = 10
    SNPRSP_DATA_LSB = 11
    SNPRSP_POISON_LSB = 267

    # FIELD WIDTHS
    RID_W = 7
    SEQ_W = 8
    OPC_W = 5
    SIZE_W = 2
    ADDR_W = 52
    STATUS_W = 3
    VALUE_W = 128
    BAR_W = 8
    CNT_W = 8
    GEN_W = 8
    OPND_W = 256
    LINE_W = 46
    MB_W = 4
    HOME_TYPE_W = 2
    SNP_ID_W = 8
    BEAT_W = 256

    # OPCODES
    OP_ADD = 0
    OP_AND = 1
    OP_OR = 2
    OP_XOR = 3
    OP_SMIN = 4
    OP_SMAX = 5
    OP_UMIN = 6
    OP_UMAX = 7
    OP_SWAP = 8
    OP_CAS = 9
    OP_LOAD = 10
    OP_FADD = 11
    OP_CAS128 = 12
    OP_MON_ARM = 13
    OP_BAR_ARRIVE = 14
    OP_BAR_QUERY = 15
    OP_ACK = 16
    OP_SYNC = 17

    # SIZES
    SIZE_32 = 0
    SIZE_64 = 1
    SIZE_128 = 2

    # RESPONSE STATUS
    ST_OK = 0
    ST_CMP_FAIL = 1
    ST_POISONED = 2
    ST_RETRY = 3
    ST_PROT_ERR = 4
    ST_SYNC = 7

    # MESSAGE TYPES
    EVT_WAKE = 0
    EVT_RELEASE = 1
    EVT_SYNC = 2
    HREQ_ACQUIRE = 0
    HREQ_WRITEBACK = 1
    HGNT_GRANT = 0
    HGNT_RETRY = 1
    HGNT_CREDIT = 2
    HGNT_WB_ACK = 3
    SNP_CLEAN_INV = 0
    SNP_INV_RET_DIRTY = 1

    # INITIAL CREDITS
    REQ_CREDITS = 8
    HGNT_CREDITS = 4
    SNP_CREDITS = 4
    RSP_CREDITS = 8
    EVT_CREDITS = 4
    HREQ_CREDITS = 4
    SNPRSP_CREDITS = 4

    # SIZES OF THE UNIT
    NUM_RID = 128
    WINDOW = 8
    SLOT_W = 3
    NUM_POOL = 256
    POOL_W = 8
    NUM_POOL_COPY = 2
    POOL_RESERVE = 64
    NUM_TRK = 64
    TRK_W = 6
    NUM_MB = 16
    NUM_SNP_SLOT = 4
    NUM_BAR = 256
    NUM_WAY = 4
    NUM_SET = 64
    NUM_BANK = 8
    WAY_W = 2
    SET_W = 6
    BANK_W = 3
    TAG_W = LINE_W - SET_W
    LINE_BYTES = 64
    GRAN_W = 64
    NUM_OP_GRAN = 2
    HOLD_OPS = 4

    # REGISTER FIELDS
    APB_ADDR_W = 12
    APB_DATA_W = 32
    APB_STRB_W = 4
    APB_PROT_W = 3
    NUM_IRQ = 6
    NUM_COUNT = 6
    LOG_ROW_W = 12
    HOME_LOG_W = 16
    SCRUB_INTERVAL_W = 16
    MISS_TIMEOUT_W = 24
    SYNC_IDLE_W = 16

    # SECDED ROWS, DATA THEN CHECK BITS
    ROW_DATA_W = 65
    ROW_CHECK_W = 8
    ROW_W = ROW_DATA_W + ROW_CHECK_W
    OPND_CHECK_W = 10
    POOL_DATA_W = 131
    POOL_CHECK_W = 9
    WB_DATA_W = 260
    WB_CHECK_W = 10
    BAR_DATA_W = 33
    BAR_CHECK_W = 7


OPCODE_NAMES = {value: name[3:] for name, value in vars(D).items() if name.startswith("OP_")}
OPCODES = {name: value for value, name in OPCODE_NAMES.items()}
STATUS_NAMES = {value: name[3:] for name, value in vars(D).items() if name.startswith("ST_")}
