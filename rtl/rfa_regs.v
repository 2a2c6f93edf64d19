// APB4 register block for configuration and status.
module rfa_regs #(
    parameter integer ENABLE_FP = 1,
    parameter integer ENABLE_CAS128 = 1,
    parameter integer ENABLE_SYNC = 1
) (
    input wire clk,
    input wire rst_n,

    // APB4
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output reg  [31:0] s_apb_prdata,
    output reg         s_apb_pready,
    output reg         s_apb_pslverr,

    // CONFIGURATION
    output reg        cfg_scrub_en,
    output reg [15:0] cfg_scrub_interval,
    output reg [ 5:0] cfg_irq_enable,
    output reg [23:0] cfg_miss_timeout,
    output reg [15:0] cfg_sync_idle,
    output reg        cfg_bar_stage_valid,
    output reg [ 7:0] cfg_bar_stage_barrier,
    output reg [ 7:0] cfg_bar_stage_members,

    // STROBES TO RFA_ERR
    output reg [5:0] rg_irq_clear,
    output reg [5:0] rg_count_clear,
    output reg       rg_err_log_clear,
    output reg       rg_home_log_clear,

    // STATUS FROM RFA_ERR
    input wire [ 5:0] er_irq_status,
    input wire [31:0] er_corr_count,
    input wire [31:0] er_uncorr_count,
    input wire [31:0] er_req_par_drops,
    input wire [31:0] er_prot_err_count,
    input wire [31:0] er_retry_count,
    input wire [31:0] er_completion_count,
    input wire [31:0] er_err_log,
    input wire [11:0] er_err_log_row,
    input wire [15:0] er_home_err_log,
    input wire [ 8:0] er_quarantine_count,

    // BARRIER TABLE STATUS FROM RFA_SYNC
    input wire sy_walk_done,
    input wire sy_stage_busy
);

  `include "rfa_defs.vh"

  // REGISTER MAP
  localparam [9:0] W_ID = 10'h000;
  localparam [9:0] W_BUILD = 10'h001;
  localparam [9:0] W_CTRL = 10'h002;
  localparam [9:0] W_SCRUB_INTERVAL = 10'h003;
  localparam [9:0] W_IRQ_STATUS = 10'h004;
  localparam [9:0] W_IRQ_ENABLE = 10'h005;
  localparam [9:0] W_MISS_TIMEOUT = 10'h006;
  localparam [9:0] W_SYNC_IDLE = 10'h007;
  localparam [9:0] W_CORR_COUNT = 10'h008;
  localparam [9:0] W_UNCORR_COUNT = 10'h009;
  localparam [9:0] W_REQ_PAR_DROPS = 10'h00A;
  localparam [9:0] W_PROT_ERR_COUNT = 10'h00B;
  localparam [9:0] W_RETRY_COUNT = 10'h00C;
  localparam [9:0] W_COMPLETION_COUNT = 10'h00D;
  localparam [9:0] W_ERR_LOG = 10'h010;
  localparam [9:0] W_ERR_LOG_ROW = 10'h011;
  localparam [9:0] W_HOME_ERR_LOG = 10'h012;
  localparam [9:0] W_QUARANTINE_COUNT = 10'h013;
  localparam [9:0] W_BAR_STAGE = 10'h014;
  localparam [9:0] W_BAR_STATUS = 10'h015;

  // RESET VALUES
  localparam [31:0] ID_VALUE = 32'h5246_4101;
  localparam [15:0] SCRUB_INTERVAL_RESET = 16'h0400;
  localparam [5:0] IRQ_ENABLE_RESET = 6'h0E;
  localparam [23:0] MISS_TIMEOUT_RESET = 24'h00_4000;
  localparam [15:0] SYNC_IDLE_RESET = 16'h0040;

  localparam [31:0] BUILD_VALUE = {
    29'd0, (ENABLE_SYNC != 0), (ENABLE_CAS128 != 0), (ENABLE_FP != 0)
  };
  localparam SYNC_BUILT = (ENABLE_SYNC != 0);

  // ACCESS PHASE
  // PREADY is low in the first access cycle and high in the second. The address is
  // decoded and the read data is sampled in the first cycle, and writes land at the end
  // of the second.
  wire        access = s_apb_psel && s_apb_penable;
  wire        first_cycle = access && !s_apb_pready;
  wire [ 9:0] word = s_apb_paddr[11:2];

  reg         mapped;
  reg  [31:0] read_value;

  always @(*) begin
    mapped     = 1'b1;
    read_value = 32'd0;
    case (word)
      W_ID:               read_value = ID_VALUE;
      W_BUILD:            read_value = BUILD_VALUE;
      W_CTRL:             read_value = {31'd0, cfg_scrub_en};
      W_SCRUB_INTERVAL:   read_value = {16'd0, cfg_scrub_interval};
      W_IRQ_STATUS:       read_value = {26'd0, er_irq_status};
      W_IRQ_ENABLE:       read_value = {26'd0, cfg_irq_enable};
      W_MISS_TIMEOUT:     read_value = {8'd0, cfg_miss_timeout};
      W_SYNC_IDLE:        read_value = {16'd0, cfg_sync_idle};
      W_CORR_COUNT:       read_value = er_corr_count;
      W_UNCORR_COUNT:     read_value = er_uncorr_count;
      W_REQ_PAR_DROPS:    read_value = er_req_par_drops;
      W_PROT_ERR_COUNT:   read_value = er_prot_err_count;
      W_RETRY_COUNT:      read_value = er_retry_count;
      W_COMPLETION_COUNT: read_value = er_completion_count;
      W_ERR_LOG:          read_value = er_err_log;
      W_ERR_LOG_ROW:      read_value = {20'd0, er_err_log_row};
      W_HOME_ERR_LOG:     read_value = {16'd0, er_home_err_log};
      W_QUARANTINE_COUNT: read_value = {23'd0, er_quarantine_count};
      W_BAR_STAGE:        read_value = 32'd0;
      W_BAR_STATUS:       read_value = SYNC_BUILT ? {30'd0, sy_stage_busy, sy_walk_done} : 32'd0;
      default:            mapped = 1'b0;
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
      s_apb_prdata  <= 32'd0;
    end else begin
      s_apb_pready  <= first_cycle;
      s_apb_pslverr <= first_cycle && (!mapped || (s_apb_pwrite && stage_refused));
      s_apb_prdata  <= (first_cycle && !s_apb_pwrite && mapped) ? read_value : 32'd0;
    end
  end

  // WRITE STROBES
  // Registered from the first access cycle, so each one is high in the cycle the
  // transfer completes and takes effect at its end.
  reg [23:0] wdata_reg;
  reg        write_reg;
  reg [ 9:0] write_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg <= 1'b0;
    end else begin
      write_reg <= write_ok;
    end
  end

  always @(posedge clk) begin
    if (write_ok) begin
      wdata_reg      <= s_apb_pwdata[23:0];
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
        W_SCRUB_INTERVAL: cfg_scrub_interval <= wdata_reg[15:0];
        W_IRQ_ENABLE:     cfg_irq_enable <= wdata_reg[5:0];
        W_MISS_TIMEOUT:   cfg_miss_timeout <= wdata_reg[23:0];
        W_SYNC_IDLE:      cfg_sync_idle <= wdata_reg[15:0];
        default:          ;
      endcase
    end
  end

  // STROBES
  always @(*) begin
    rg_irq_clear          = 6'd0;
    rg_count_clear        = 6'd0;
    rg_err_log_clear      = 1'b0;
    rg_home_log_clear     = 1'b0;
    cfg_bar_stage_valid   = 1'b0;
    cfg_bar_stage_barrier = wdata_reg[7:0];
    cfg_bar_stage_members = wdata_reg[15:8];
    if (write_reg) begin
      case (write_word_reg)
        W_IRQ_STATUS:       rg_irq_clear = wdata_reg[5:0];
        W_CORR_COUNT:       rg_count_clear[0] = 1'b1;
        W_UNCORR_COUNT:     rg_count_clear[1] = 1'b1;
        W_REQ_PAR_DROPS:    rg_count_clear[2] = 1'b1;
        W_PROT_ERR_COUNT:   rg_count_clear[3] = 1'b1;
        W_RETRY_COUNT:      rg_count_clear[4] = 1'b1;
        W_COMPLETION_COUNT: rg_count_clear[5] = 1'b1;
        W_ERR_LOG:          rg_err_log_clear = wdata_reg[0];
        W_HOME_ERR_LOG:     rg_home_log_clear = wdata_reg[0];
        W_BAR_STAGE:        cfg_bar_stage_valid = SYNC_BUILT;
        default:            ;
      endcase
    end
  end

  // PSTRB, PPROT and the byte offset are ignored, and no field reaches above bit 23.
  wire unused_ok = &{1'b0, s_apb_pstrb, s_apb_pprot, s_apb_paddr[1:0], s_apb_pwdata[31:24]};

endmodule
