// Sizes and flit widths, as macros so that module headers can name their port widths.
`ifndef RFA_WIDTHS_VH
`define RFA_WIDTHS_VH

`define RFA_RID_W 7
`define RFA_NUM_RID 128
`define RFA_SEQ_W 8
`define RFA_OPC_W 5
`define RFA_SIZE_W 2
`define RFA_ADDR_W 52
`define RFA_LINE_W 46            // addr[51:6]
`define RFA_OPND_W 256
`define RFA_VALUE_W 128
`define RFA_STATUS_W 3
`define RFA_LINE_BYTES 64
`define RFA_BEAT_W 256
`define RFA_GRAN_W 64            // one data bank row
`define RFA_NUM_BANK 8
`define RFA_BANK_W 3
`define RFA_NUM_SET 64
`define RFA_SET_W 6
`define RFA_NUM_WAY 4
`define RFA_WAY_W 2
`define RFA_TAG_W 40             // addr[51:12]
`define RFA_ROW_W 73             // 64 data, 1 poison, 8 check
`define RFA_NUM_TRK 64
`define RFA_TRK_W 6
`define RFA_NUM_POOL 256
`define RFA_POOL_W 8
`define RFA_POOL_RESERVE 64
`define RFA_WINDOW 8
`define RFA_SLOT_W 3
`define RFA_NUM_MB 16
`define RFA_MB_W 4
`define RFA_NUM_SNP_SLOT 4
`define RFA_SNP_ID_W 8
`define RFA_HOLD_OPS 4
`define RFA_NUM_BAR 256
`define RFA_BAR_W 8
`define RFA_GEN_W 8
`define RFA_CNT_W 8              // credit sync running count
`define RFA_REQ_W 338
`define RFA_REQ_PAR_W 11
`define RFA_RSP_W 146
`define RFA_RSP_PAR_W 5
`define RFA_EVT_W 25
`define RFA_EVT_PAR_W 1
`define RFA_HREQ_W 315
`define RFA_HREQ_PAR_W 10
`define RFA_HGNT_W 267
`define RFA_HGNT_PAR_W 9
`define RFA_SNP_W 55
`define RFA_SNP_PAR_W 2
`define RFA_SNPRSP_W 271
`define RFA_SNPRSP_PAR_W 9
`define RFA_ROW_DATA_W 65        // 64 data and the poison bit
`define RFA_ROW_CHECK_W 8
`define RFA_OPND_CHECK_W 10
`define RFA_POOL_DATA_W 131      // status and 128-bit value
`define RFA_POOL_CHECK_W 9
`define RFA_WB_DATA_W 260        // one beat and its poison bits
`define RFA_WB_CHECK_W 10
`define RFA_BAR_DATA_W 33
`define RFA_BAR_CHECK_W 7

// UNIT SIZES
`define RFA_WAY_STATE_W 3
`define RFA_SNOOP_KIND_W 3
`define RFA_DQ_CLASS_W 2
`define RFA_REPLAY_DEPTH 8         // replay requests queued in rfa_dedupe
`define RFA_RPL_FREE_W 4
`define RFA_IMM_DEPTH 4            // immediate responses queued in rfa_ingress
`define RFA_HOME_TYPE_W 2
`define RFA_ALU_TAG_W 40         // carried through the ALU untouched
`define RFA_NUM_OP_GRAN 2        // granules one operation can touch
`define RFA_NUM_EVENT 3          // FILL_DONE, LOST and WRITE
`define RFA_NUM_HOLD 2           // snoop match and yield taken
`define RFA_TAG_UPD_NUM 9        // update records of the tag stage
`define RFA_TAG_UPD_DATA_W 5     // data bits of those records
`define RFA_NUM_POOL_COPY 2
`define RFA_NUM_IRQ 6
`define RFA_NUM_COUNT 6
`define RFA_LOG_ROW_W 12
`define RFA_HOME_LOG_W 16
`define RFA_SCRUB_INTERVAL_W 16
`define RFA_MISS_TIMEOUT_W 24
`define RFA_SYNC_IDLE_W 16

// LINK CREDITS AT RESET
`define RFA_REQ_CREDITS 8
`define RFA_HGNT_CREDITS 4
`define RFA_SNP_CREDITS 4
`define RFA_RSP_CREDITS 8
`define RFA_EVT_CREDITS 4
`define RFA_HREQ_CREDITS 4
`define RFA_SNPRSP_CREDITS 4

// APB
`define RFA_APB_ADDR_W 12
`define RFA_APB_DATA_W 32
`define RFA_APB_STRB_W 4
`define RFA_APB_PROT_W 3

`endif
