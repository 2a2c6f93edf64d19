// APB4 register block for configuration and status.
`include "rfa_widths.vh"
module rfa_regs #(
    parameter integer ENABLE_FP = 1,
    parameter integer ENABLE_CAS128 = 1,
    parameter integer ENABLE_SYNC = 1,
    parameter integer NUM_IRQ = `RFA_NUM_IRQ,
    parameter integer NUM_COUNT = `RFA_NUM_COUNT,
    parameter integer SCRUB_INTERVAL_W = `RFA_SCRUB_INTERVAL_W,
    parameter integer MISS_TIMEOUT_W = `RFA_MISS_TIMEOUT_W,
    parameter integer SYNC_IDLE_W = `RFA_SYNC_IDLE_W,
    parameter integer LOG_ROW_W = `RFA_LOG_ROW_W,
    parameter integer HOME_LOG_W = `RFA_HOME_LOG_W,
    parameter integer MEMBER_W = `RFA_RID_W + 1,  // derived, leave at default
    parameter integer QUARANTINE_COUNT_W = $clog2(`RFA_NUM_SET * `RFA_NUM_WAY + 1)  // derived
) (
    input wire clk,
    input wire rst_n,

    // APB4
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`RFA_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`RFA_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`RFA_APB_STRB_W-1:0] s_apb_pstrb,
    input  wire [`RFA_APB_PROT_W-1:0] s_apb_pprot,
    output reg  [`RFA_APB_DATA_W-1:0] s_apb_prdata,
    output reg                        s_apb_pready,
    output reg                        s_apb_pslverr,

    // CONFIGURATION
    output reg                        cfg_scrub_en,
    output reg [SCRUB_INTERVAL_W-1:0] cfg_scrub_interval,
    output reg [         NUM_IRQ-1:0] cfg_irq_enable,
    output reg [  MISS_TIMEOUT_W-1:0] cfg_miss_timeout,
    output reg [     SYNC_IDLE_W-1:0] cfg_sync_idle,
    output reg                        cfg_bar_stage_valid,
    output reg [      `RFA_BAR_W-1:0] cfg_bar_stage_barrier,
    output reg [        MEMBER_W-1:0] cfg_bar_stage_members,

    // STROBES TO RFA_ERR
    output reg [  NUM_IRQ-1:0] rg_irq_clear,
    output reg [NUM_COUNT-1:0] rg_count_clear,
    output reg                 rg_err_log_clear,
    output reg                 rg_home_log_clear,

    // STATUS FROM RFA_ERR
    input wire [NUM_IRQ-1:0] er_irq_status,
    input wire [`RFA_APB_DATA_W-1:0] er_corr_count,
    input wire [`RFA_APB_DATA_W-1:0] er_uncorr_count,
    input wire [`RFA_APB_DATA_W-1:0] er_req_par_drops,
    input wire [`RFA_APB_DATA_W-1:0] er_prot_err_count,
    input wire [`RFA_APB_DATA_W-1:0] er_retry_count,
    input wire [`RFA_APB_DATA_W-1:0] er_completion_count,
    input wire [`RFA_APB_DATA_W-1:0] er_err_log,
    input wire [LOG_ROW_W-1:0] er_err_log_row,
    input wire [HOME_LOG_W-1:0] er_home_err_log,
    input wire [QUARANTINE_COUNT_W-1:0] er_quarantine_count,

    // BARRIER TABLE STATUS FROM RFA_SYNC
    input wire sy_walk_done,
    input wire sy_stage_busy
);

  `include "rfa_defs.vh"

  localparam integer BYTE_OFFSET_W = $clog2(`RFA_APB_STRB_W);
  localparam integer WORD_W = `RFA_APB_ADDR_W - BYTE_OFFSET_W;
  localparam integer WDATA_W = MISS_TIMEOUT_W;  // widest writable field
  localparam integer STAGE_MEMBERS_LSB = 8;
  localparam integer BAR_STATUS_W = 2;
  localparam [`RFA_APB_DATA_W-1:0] DATA_ZERO = {`RFA_APB_DATA_W{1'b0}};

  // Counter clear bits, in the order of rg_count_clear.
  localparam integer C_CORR = 0;
  localparam integer C_UNCORR = 1;
  localparam integer C_REQ_PAR = 2;
  localparam integer C_PROT = 3;
  localparam integer C_RETRY = 4;
  localparam integer C_COMPLETION = 5;

  // REGISTER MAP
  localparam [WORD_W-1:0] W_ID = 'h000;
  localparam [WORD_W-1:0] W_BUILD = 'h001;
  localparam [WORD_W-1:0] W_CTRL = 'h002;
  localparam [WORD_W-1:0] W_SCRUB_INTERVAL = 'h003;
  localparam [WORD_W-1:0] W_IRQ_STATUS = 'h004;
  localparam [WORD_W-1:0] W_IRQ_ENABLE = 'h005;
  localparam [WORD_W-1:0] W_MISS_TIMEOUT = 'h006;
  localparam [WORD_W-1:0] W_SYNC_IDLE = 'h007;
  localparam [WORD_W-1:0] W_CORR_COUNT = 'h008;
  localparam [WORD_W-1:0] W_UNCORR_COUNT = 'h009;
  localparam [WORD_W-1:0] W_REQ_PAR_DROPS = 'h00A;
  localparam [WORD_W-1:0] W_PROT_ERR_COUNT = 'h00B;
  localparam [WORD_W-1:0] W_RETRY_COUNT = 'h00C;
  localparam [WORD_W-1:0] W_COMPLETION_COUNT = 'h00D;
  localparam [WORD_W-1:0] W_ERR_LOG = 'h010;
  localparam [WORD_W-1:0] W_ERR_LOG_ROW = 'h011;
  localparam [WORD_W-1:0] W_HOME_ERR_LOG = 'h012;
  localparam [WORD_W-1:0] W_QUARANTINE_COUNT = 'h013;
  localparam [WORD_W-1:0] W_BAR_STAGE = 'h014;
  localparam [WORD_W-1:0] W_BAR_STATUS = 'h015;

  // RESET VALUES
  localparam [`RFA_APB_DATA_W-1:0] ID_VALUE = 'h5246_4101;
  localparam [SCRUB_INTERVAL_W-1:0] SCRUB_INTERVAL_RESET = 'h0400;
  localparam [NUM_IRQ-1:0] IRQ_ENABLE_RESET = 'h0E;
  localparam [MISS_TIMEOUT_W-1:0] MISS_TIMEOUT_RESET = 'h00_4000;
  localparam [SYNC_IDLE_W-1:0] SYNC_IDLE_RESET = 'h0040;

  localparam integer BUILD_W = 3;
  localparam [`RFA_APB_DATA_W-1:0] BUILD_VALUE = {
    {(`RFA_APB_DATA_W - BUILD_W) {1'b0}}, (ENABLE_SYNC != 0), (ENABLE_CAS128 != 0), (ENABLE_FP != 0)
  };
  localparam SYNC_BUILT = (ENABLE_SYNC != 0);

  // ACCESS PHASE
  // PREADY is low in the first access cycle and high in the second. The address is
  // decoded and the read data is sampled in the first cycle, and writes land at the end
  // of the second.
  wire                       access = s_apb_psel && s_apb_penable;
  wire                       first_cycle = access && !s_apb_pready;
  wire [         WORD_W-1:0] word = s_apb_paddr[`RFA_APB_ADDR_W-1:BYTE_OFFSET_W];

  reg                        mapped;
  reg  [`RFA_APB_DATA_W-1:0] read_value;

  always @(*) begin
    mapped     = 1'b1;
    read_value = DATA_ZERO;
    case (word)
      W_ID: read_value = ID_VALUE;
      W_BUILD: read_value = BUILD_VALUE;
      W_CTRL: read_value[0] = cfg_scrub_en;
      W_SCRUB_INTERVAL: read_value[SCRUB_INTERVAL_W-1:0] = cfg_scrub_interval;
      W_IRQ_STATUS: read_value[NUM_IRQ-1:0] = er_irq_status;
      W_IRQ_ENABLE: read_value[NUM_IRQ-1:0] = cfg_irq_enable;
      W_MISS_TIMEOUT: read_value[MISS_TIMEOUT_W-1:0] = cfg_miss_timeout;
      W_SYNC_IDLE: read_value[SYNC_IDLE_W-1:0] = cfg_sync_idle;
      W_CORR_COUNT: read_value = er_corr_count;
      W_UNCORR_COUNT: read_value = er_uncorr_count;
      W_REQ_PAR_DROPS: read_value = er_req_par_drops;
      W_PROT_ERR_COUNT: read_value = er_prot_err_count;
      W_RETRY_COUNT: read_value = er_retry_count;
      W_COMPLETION_COUNT: read_value = er_completion_count;
      W_ERR_LOG: read_value = er_err_log;
      W_ERR_LOG_ROW: read_value[LOG_ROW_W-1:0] = er_err_log_row;
      W_HOME_ERR_LOG: read_value[HOME_LOG_W-1:0] = er_home_err_log;
      W_QUARANTINE_COUNT: read_value[QUARANTINE_COUNT_W-1:0] = er_quarantine_count;
      W_BAR_STAGE: read_value = DATA_ZERO;
      W_BAR_STATUS:
      read_value[BAR_STATUS_W-1:0] = {SYNC_BUILT && sy_stage_busy, SYNC_BUILT && sy_walk_done};
      default: mapped = 1'b0;
    endcase
  end

  // A staging write is refused while the barrier table cannot take it.
  wire stage_refused = SYNC_BUILT && (word == W_BAR_STAGE) && (sy_stage_busy || !sy_walk_done);
  wire write_ok = first_cycle && s_apb_pwrite && mapped && !stage_refused;

  // RESPONSE
  always @(posedge clk) begin
    if (!rst_n) begin
      s_apb_pready  <= 1'b0;
      s_apb_pslverr <= 1'b0;
      s_apb_prdata  <= DATA_ZERO;
    end else begin
      s_apb_pready  <= first_cycle;
      s_apb_pslverr <= first_cycle && (!mapped || (s_apb_pwrite && stage_refused));
      s_apb_prdata  <= (first_cycle && !s_apb_pwrite && mapped) ? read_value : DATA_ZERO;
    end
  end

  // WRITE STROBES
  // Registered from the first access cycle, so each one is high in the cycle the
  // transfer completes and takes effect at its end.
  reg [WDATA_W-1:0] wdata_reg;
  reg write_reg;
  reg [WORD_W-1:0] write_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg <= 1'b0;
    end else begin
      write_reg <= write_ok;
    end
  end

  always @(posedge clk) begin
    if (write_ok) begin
      wdata_reg      <= s_apb_pwdata[WDATA_W-1:0];
      write_word_reg <= word;
    end
  end

  // CONFIGURATION REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_scrub_en       <= 1'b0;
      cfg_scrub_interval <= SCRUB_INTERVAL_RESET;
      cfg_irq_enable     <= IRQ_ENABLE_RESET;
      cfg_miss_timeout   <= MISS_TIMEOUT_RESET;
      cfg_sync_idle      <= SYNC_IDLE_RESET;
    end else if (write_reg) begin
      case (write_word_reg)
        W_CTRL:           cfg_scrub_en <= wdata_reg[0];
        W_SCRUB_INTERVAL: cfg_scrub_interval <= wdata_reg[SCRUB_INTERVAL_W-1:0];
        W_IRQ_ENABLE:     cfg_irq_enable <= wdata_reg[NUM_IRQ-1:0];
        W_MISS_TIMEOUT:   cfg_miss_timeout <= wdata_reg[MISS_TIMEOUT_W-1:0];
        W_SYNC_IDLE:      cfg_sync_idle <= wdata_reg[SYNC_IDLE_W-1:0];
        default:          ;
      endcase
    end
  end

  // STROBES
  always @(*) begin
    rg_irq_clear          = {NUM_IRQ{1'b0}};
    rg_count_clear        = {NUM_COUNT{1'b0}};
    rg_err_log_clear      = 1'b0;
    rg_home_log_clear     = 1'b0;
    cfg_bar_stage_valid   = 1'b0;
    cfg_bar_stage_barrier = wdata_reg[0+:RFA_BAR_W];
    cfg_bar_stage_members = wdata_reg[STAGE_MEMBERS_LSB+:MEMBER_W];
    if (write_reg) begin
      case (write_word_reg)
        W_IRQ_STATUS:       rg_irq_clear = wdata_reg[NUM_IRQ-1:0];
        W_CORR_COUNT:       rg_count_clear[C_CORR] = 1'b1;
        W_UNCORR_COUNT:     rg_count_clear[C_UNCORR] = 1'b1;
        W_REQ_PAR_DROPS:    rg_count_clear[C_REQ_PAR] = 1'b1;
        W_PROT_ERR_COUNT:   rg_count_clear[C_PROT] = 1'b1;
        W_RETRY_COUNT:      rg_count_clear[C_RETRY] = 1'b1;
        W_COMPLETION_COUNT: rg_count_clear[C_COMPLETION] = 1'b1;
        W_ERR_LOG:          rg_err_log_clear = wdata_reg[0];
        W_HOME_ERR_LOG:     rg_home_log_clear = wdata_reg[0];
        W_BAR_STAGE:        cfg_bar_stage_valid = SYNC_BUILT;
        default:            ;
      endcase
    end
  end

  // PSTRB, PPROT and the byte offset are ignored, and no field reaches above WDATA_W.
  wire unused_ok = &{
    1'b0,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_paddr[BYTE_OFFSET_W-1:0],
    s_apb_pwdata[`RFA_APB_DATA_W-1:WDATA_W]
  };

endmodule
