// Error counters, first-error logs, the quarantine map and the interrupt.
`include "rfa_widths.vh"
module rfa_err #(
    parameter integer NUM_IRQ = `RFA_NUM_IRQ,
    parameter integer NUM_COUNT = `RFA_NUM_COUNT,
    parameter integer COUNT_W = `RFA_APB_DATA_W,
    parameter integer LOG_ROW_W = `RFA_LOG_ROW_W,
    parameter integer HOME_LOG_W = `RFA_HOME_LOG_W,
    parameter integer HOME_TYPE_W = `RFA_HOME_TYPE_W,
    parameter integer NUM_POOL_COPY = `RFA_NUM_POOL_COPY,
    parameter integer BANK_COUNT_W = $clog2(`RFA_NUM_BANK + 1),  // derived, leave at default
    parameter integer GRAN_ID_W = `RFA_SET_W + `RFA_WAY_W + `RFA_BANK_W,  // derived
    parameter integer WB_ROW_ID_W = `RFA_MB_W + 1,  // derived, leave at default
    parameter integer QUARANTINE_COUNT_W = $clog2(`RFA_NUM_SET * `RFA_NUM_WAY + 1)  // derived
) (
    input wire clk,
    input wire rst_n,

    // CACHE DATA ERRORS
    input wire                        ca_ce,
    input wire                        ca_ue,
    input wire [    BANK_COUNT_W-1:0] ca_ce_count,
    input wire [    BANK_COUNT_W-1:0] ca_ue_count,
    input wire [       GRAN_ID_W-1:0] ca_err_row,
    input wire [`RFA_ROW_CHECK_W-1:0] ca_err_syndrome,

    // OPERAND RAM ERRORS
    input wire                         tr_ce,
    input wire                         tr_ue,
    input wire [`RFA_OPND_CHECK_W-1:0] tr_err_syndrome,
    input wire [       `RFA_TRK_W-1:0] tr_err_row,

    // POOL ERRORS, ONE BIT PER COPY
    input wire [NUM_POOL_COPY-1:0] dd_ce,
    input wire [NUM_POOL_COPY-1:0] dd_ue,
    input wire [`RFA_POOL_CHECK_W-1:0] dd_syndrome0,
    input wire [`RFA_POOL_CHECK_W-1:0] dd_syndrome1,
    input wire [`RFA_POOL_W-1:0] dd_err_row,

    // WRITEBACK RAM ERRORS
    input wire                       co_ce,
    input wire                       co_ue,
    input wire [`RFA_WB_CHECK_W-1:0] co_err_syndrome,
    input wire [    WB_ROW_ID_W-1:0] co_err_row,

    // BARRIER RAM ERRORS
    input wire                        sy_ce,
    input wire                        sy_ue,
    input wire [`RFA_BAR_CHECK_W-1:0] sy_err_syndrome,
    input wire [      `RFA_BAR_W-1:0] sy_err_row,

    // REQUEST AND RESPONSE EVENTS
    input wire ig_par_err,
    input wire ig_prot_err,
    input wire ig_ack_err,
    input wire rs_retry_sent,
    input wire rs_cap_count,

    // HOME CHANNEL
    input wire                     co_home_err,
    input wire                     co_home_err_chan,
    input wire                     co_home_err_kind,
    input wire [  HOME_TYPE_W-1:0] co_home_err_type,
    input wire                     co_home_err_beat,
    input wire [`RFA_SNP_ID_W-1:0] co_home_err_id,
    input wire                     co_tmo,

    // QUARANTINE
    input  wire                                 ca_qrt_valid,
    input  wire [               `RFA_SET_W-1:0] ca_qrt_set,
    input  wire [               `RFA_WAY_W-1:0] ca_qrt_way,
    output wire [`RFA_NUM_SET*`RFA_NUM_WAY-1:0] er_quarantine,

    // REGISTER ACCESS
    input wire [NUM_IRQ-1:0] cfg_irq_enable,
    input wire [NUM_IRQ-1:0] rg_irq_clear,
    input wire [NUM_COUNT-1:0] rg_count_clear,  // CORR, UNCORR, REQ_PAR, PROT, RETRY, COMPLETION
    input wire rg_err_log_clear,
    input wire rg_home_log_clear,
    output wire [NUM_IRQ-1:0] er_irq_status,
    output wire [COUNT_W-1:0] er_corr_count,
    output wire [COUNT_W-1:0] er_uncorr_count,
    output wire [COUNT_W-1:0] er_req_par_drops,
    output wire [COUNT_W-1:0] er_prot_err_count,
    output wire [COUNT_W-1:0] er_retry_count,
    output wire [COUNT_W-1:0] er_completion_count,
    output wire [`RFA_APB_DATA_W-1:0] er_err_log,  // ERR_LOG register image
    output wire [LOG_ROW_W-1:0] er_err_log_row,
    output wire [HOME_LOG_W-1:0] er_home_err_log,  // HOME_ERR_LOG register image
    output wire [QUARANTINE_COUNT_W-1:0] er_quarantine_count,

    output reg irq
);

  `include "rfa_defs.vh"

  localparam integer INC_W = BANK_COUNT_W + 1;
  localparam integer SYND_W = RFA_OPND_CHECK_W;  // widest syndrome
  localparam integer NUM_RAM = 6;
  localparam integer RAM_ID_W = $clog2(NUM_RAM);
  localparam integer NUM_LOC = RFA_NUM_SET * RFA_NUM_WAY;
  localparam integer LOC_W = RFA_SET_W + RFA_WAY_W;

  // ERR_LOG fields
  localparam integer LOG_RAM_LSB = 4;
  localparam integer LOG_SYND_LSB = 16;
  localparam integer LOG_FLAGS_W = 2;  // UNCORR and VALID

  // Counter indices, shared with rg_count_clear.
  localparam integer C_CORR = 0;
  localparam integer C_UNCORR = 1;
  localparam integer C_REQ_PAR = 2;
  localparam integer C_PROT = 3;
  localparam integer C_RETRY = 4;
  localparam integer C_COMPLETION = 5;

  // IRQ causes.
  localparam integer IRQ_CORR = 0;
  localparam integer IRQ_UNCORR = 1;
  localparam integer IRQ_HOME_ERR = 2;
  localparam integer IRQ_MISS_TIMEOUT = 3;
  localparam integer IRQ_PROT_ERR = 4;
  localparam integer IRQ_REQ_PARITY = 5;

  // RAM ids of ERR_LOG.
  localparam [RAM_ID_W-1:0] RAM_CACHE = 0;
  localparam [RAM_ID_W-1:0] RAM_OPERAND = 1;
  localparam [RAM_ID_W-1:0] RAM_POOL0 = 2;
  localparam [RAM_ID_W-1:0] RAM_POOL1 = 3;
  localparam [RAM_ID_W-1:0] RAM_WRITEBACK = 4;
  localparam [RAM_ID_W-1:0] RAM_BARRIER = 5;

  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [INC_W-1:0] INC_ZERO = {INC_W{1'b0}};

  function [INC_W-1:0] inc;
    input flag;
    begin
      inc = {{(INC_W - 1) {1'b0}}, flag};
    end
  endfunction

  // EVENT SUMS
  wire [INC_W-1:0] corr_inc = (ca_ce ? {1'b0, ca_ce_count} : INC_ZERO) + inc(
      tr_ce
  ) + inc(
      dd_ce[0]
  ) + inc(
      dd_ce[1]
  ) + inc(
      co_ce
  ) + inc(
      sy_ce
  );
  wire [INC_W-1:0] uncorr_inc = (ca_ue ? {1'b0, ca_ue_count} : INC_ZERO) + inc(
      tr_ue
  ) + inc(
      dd_ue[0]
  ) + inc(
      dd_ue[1]
  ) + inc(
      co_ue
  ) + inc(
      sy_ue
  );
  wire [INC_W-1:0] par_inc = inc(ig_par_err);
  wire [INC_W-1:0] prot_inc = inc(ig_prot_err) + inc(ig_ack_err);
  wire [INC_W-1:0] retry_inc = inc(rs_retry_sent);
  wire [INC_W-1:0] completion_inc = inc(rs_cap_count);

  wire [NUM_COUNT*INC_W-1:0] count_inc = {
    completion_inc, retry_inc, prot_inc, par_inc, uncorr_inc, corr_inc
  };

  // SATURATING COUNTERS
  // A clearing write wins over an event in the same cycle, and the event is lost.
  reg [COUNT_W-1:0] count_reg[0:NUM_COUNT-1];

  genvar c;
  generate
    for (c = 0; c < NUM_COUNT; c = c + 1) begin : g_count
      wire [COUNT_W:0] sum = {1'b0, count_reg[c]}
                           + {{(COUNT_W + 1 - INC_W) {1'b0}}, count_inc[c*INC_W+:INC_W]};

      always @(posedge clk) begin
        if (!rst_n || rg_count_clear[c]) begin
          count_reg[c] <= {COUNT_W{1'b0}};
        end else if (sum[COUNT_W]) begin
          count_reg[c] <= COUNT_MAX;
        end else begin
          count_reg[c] <= sum[COUNT_W-1:0];
        end
      end
    end
  endgenerate

  assign er_corr_count       = count_reg[C_CORR];
  assign er_uncorr_count     = count_reg[C_UNCORR];
  assign er_req_par_drops    = count_reg[C_REQ_PAR];
  assign er_prot_err_count   = count_reg[C_PROT];
  assign er_retry_count      = count_reg[C_RETRY];
  assign er_completion_count = count_reg[C_COMPLETION];

  // SRAM ERROR PICK
  // Uncorrectable errors come first, then the fixed RAM order of the RAM field.
  wire any_ue = ca_ue || tr_ue || (|dd_ue) || co_ue || sy_ue;
  wire any_ce = ca_ce || tr_ce || (|dd_ce) || co_ce || sy_ce;

  // Source bits sit at their RAM ids.
  wire [NUM_RAM-1:0] ue_source = {sy_ue, co_ue, dd_ue[1], dd_ue[0], tr_ue, ca_ue};
  wire [NUM_RAM-1:0] ce_source = {sy_ce, co_ce, dd_ce[1], dd_ce[0], tr_ce, ca_ce};
  wire [NUM_RAM-1:0] pick_source = any_ue ? ue_source : ce_source;

  reg [RAM_ID_W-1:0] pick_ram;
  reg [SYND_W-1:0] pick_syndrome;
  reg [LOG_ROW_W-1:0] pick_row;

  always @(*) begin
    if (pick_source[RAM_CACHE]) begin
      pick_ram      = RAM_CACHE;
      pick_syndrome = {{(SYND_W - RFA_ROW_CHECK_W) {1'b0}}, ca_err_syndrome};
      pick_row      = {{(LOG_ROW_W - GRAN_ID_W) {1'b0}}, ca_err_row};
    end else if (pick_source[RAM_OPERAND]) begin
      pick_ram      = RAM_OPERAND;
      pick_syndrome = {{(SYND_W - RFA_OPND_CHECK_W) {1'b0}}, tr_err_syndrome};
      pick_row      = {{(LOG_ROW_W - RFA_TRK_W) {1'b0}}, tr_err_row};
    end else if (pick_source[RAM_POOL0]) begin
      pick_ram      = RAM_POOL0;
      pick_syndrome = {{(SYND_W - RFA_POOL_CHECK_W) {1'b0}}, dd_syndrome0};
      pick_row      = {{(LOG_ROW_W - RFA_POOL_W) {1'b0}}, dd_err_row};
    end else if (pick_source[RAM_POOL1]) begin
      pick_ram      = RAM_POOL1;
      pick_syndrome = {{(SYND_W - RFA_POOL_CHECK_W) {1'b0}}, dd_syndrome1};
      pick_row      = {{(LOG_ROW_W - RFA_POOL_W) {1'b0}}, dd_err_row};
    end else if (pick_source[RAM_WRITEBACK]) begin
      pick_ram      = RAM_WRITEBACK;
      pick_syndrome = {{(SYND_W - RFA_WB_CHECK_W) {1'b0}}, co_err_syndrome};
      pick_row      = {{(LOG_ROW_W - WB_ROW_ID_W) {1'b0}}, co_err_row};
    end else begin
      pick_ram      = RAM_BARRIER;
      pick_syndrome = {{(SYND_W - RFA_BAR_CHECK_W) {1'b0}}, sy_err_syndrome};
      pick_row      = {{(LOG_ROW_W - RFA_BAR_W) {1'b0}}, sy_err_row};
    end
  end

  // ERR_LOG
  // The clear lands first, so an error in the cycle of the clearing write is logged.
  reg                  log_valid_reg;
  reg                  log_uncorr_reg;
  reg  [ RAM_ID_W-1:0] log_ram_reg;
  reg  [   SYND_W-1:0] log_syndrome_reg;
  reg  [LOG_ROW_W-1:0] log_row_reg;

  wire                 log_open = !log_valid_reg || rg_err_log_clear;
  wire                 log_take = (any_ue && (log_open || !log_uncorr_reg)) || (any_ce && log_open);

  always @(posedge clk) begin
    if (!rst_n) begin
      log_valid_reg    <= 1'b0;
      log_uncorr_reg   <= 1'b0;
      log_ram_reg      <= {RAM_ID_W{1'b0}};
      log_syndrome_reg <= {SYND_W{1'b0}};
      log_row_reg      <= {LOG_ROW_W{1'b0}};
    end else if (log_take) begin
      log_valid_reg    <= 1'b1;
      log_uncorr_reg   <= any_ue;
      log_ram_reg      <= pick_ram;
      log_syndrome_reg <= pick_syndrome;
      log_row_reg      <= pick_row;
    end else if (rg_err_log_clear) begin
      log_valid_reg <= 1'b0;
    end
  end

  assign er_err_log = {
    {(`RFA_APB_DATA_W - LOG_SYND_LSB - SYND_W) {1'b0}},
    log_syndrome_reg,
    {(LOG_SYND_LSB - LOG_RAM_LSB - RAM_ID_W) {1'b0}},
    log_ram_reg,
    {(LOG_RAM_LSB - LOG_FLAGS_W) {1'b0}},
    log_uncorr_reg,
    log_valid_reg
  };
  assign er_err_log_row = log_row_reg;

  // HOME_ERR_LOG
  reg                     home_valid_reg;
  reg                     home_chan_reg;
  reg                     home_kind_reg;
  reg  [ HOME_TYPE_W-1:0] home_type_reg;
  reg                     home_beat_reg;
  reg  [RFA_SNP_ID_W-1:0] home_id_reg;

  wire                    home_take = co_home_err && (!home_valid_reg || rg_home_log_clear);

  always @(posedge clk) begin
    if (!rst_n) begin
      home_valid_reg <= 1'b0;
      home_chan_reg  <= 1'b0;
      home_kind_reg  <= 1'b0;
      home_type_reg  <= {HOME_TYPE_W{1'b0}};
      home_beat_reg  <= 1'b0;
      home_id_reg    <= {RFA_SNP_ID_W{1'b0}};
    end else if (home_take) begin
      home_valid_reg <= 1'b1;
      home_chan_reg  <= co_home_err_chan;
      home_kind_reg  <= co_home_err_kind;
      home_type_reg  <= co_home_err_type;
      home_beat_reg  <= co_home_err_beat;
      home_id_reg    <= co_home_err_id;
    end else if (rg_home_log_clear) begin
      home_valid_reg <= 1'b0;
    end
  end

  assign er_home_err_log = {
    home_id_reg,
    1'b0,
    home_beat_reg,
    home_type_reg,
    1'b0,
    home_kind_reg,
    home_chan_reg,
    home_valid_reg
  };

  // QUARANTINE MAP
  // A way is refused when the other three ways of its set are already quarantined, so
  // every set keeps one usable way.
  reg [NUM_LOC-1:0] quarantine_reg;
  reg [QUARANTINE_COUNT_W-1:0] quarantine_count_reg;

  wire [RFA_NUM_WAY-1:0] qrt_set_ways = quarantine_reg[{
    ca_qrt_set, {RFA_WAY_W{1'b0}}
  }+:RFA_NUM_WAY];
  wire [RFA_NUM_WAY-1:0] qrt_way_bit = {{(RFA_NUM_WAY - 1) {1'b0}}, 1'b1} << ca_qrt_way;
  wire qrt_others_full = &(qrt_set_ways | qrt_way_bit);
  wire qrt_take = ca_qrt_valid && !(|(qrt_set_ways & qrt_way_bit)) && !qrt_others_full;

  reg [NUM_LOC-1:0] quarantine_next;
  integer loc;

  always @(*) begin
    quarantine_next = quarantine_reg;
    for (loc = 0; loc < NUM_LOC; loc = loc + 1) begin
      if (qrt_take && ({ca_qrt_set, ca_qrt_way} == loc[LOC_W-1:0])) begin
        quarantine_next[loc] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      quarantine_reg       <= {NUM_LOC{1'b0}};
      quarantine_count_reg <= {QUARANTINE_COUNT_W{1'b0}};
    end else begin
      quarantine_reg <= quarantine_next;
      if (qrt_take) begin
        quarantine_count_reg <= quarantine_count_reg + 1'b1;
      end
    end
  end

  assign er_quarantine       = quarantine_reg;
  assign er_quarantine_count = quarantine_count_reg;

  // IRQ STATUS
  // An event in the cycle of a W1C write sets its bit again.
  reg  [NUM_IRQ-1:0] irq_status_reg;
  wire [NUM_IRQ-1:0] irq_set;

  assign irq_set[IRQ_CORR]         = any_ce;
  assign irq_set[IRQ_UNCORR]       = any_ue;
  assign irq_set[IRQ_HOME_ERR]     = co_home_err;
  assign irq_set[IRQ_MISS_TIMEOUT] = co_tmo;
  assign irq_set[IRQ_PROT_ERR]     = ig_prot_err || ig_ack_err;
  assign irq_set[IRQ_REQ_PARITY]   = ig_par_err;

  wire [NUM_IRQ-1:0] irq_status_next = (irq_status_reg & ~rg_irq_clear) | irq_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {NUM_IRQ{1'b0}};
      irq            <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq            <= |(irq_status_next & cfg_irq_enable);
    end
  end

  assign er_irq_status = irq_status_reg;

endmodule
