// Bank-slot reservations, issue limits and the choice of fill, read-out or scrub.
module rfa_cache_issue (
    input wire clk,
    input wire rst_n,

    // ISSUE REGISTER AND PSEUDO PICK OF THIS CYCLE
    input wire       is_valid,
    input wire [2:0] is_bank,
    input wire [1:0] is_skip_read,
    input wire       is_two,
    input wire       is_fp,
    input wire [1:0] q3_kind,
    input wire       q3_beat,
    input wire       xr_valid,
    input wire [6:0] rs_cq_free,

    // PSEUDO-OPERATION REQUESTS
    input wire       co_fill_valid,
    input wire [7:0] fill_index,
    input wire       co_fill_beat,
    input wire       co_rdo_valid,
    input wire [7:0] rdo_index,
    input wire       rdo_way_busy,   // an access to the read-out way is in flight
    input wire       scrub_way_busy,

    // WAY STATE
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [767:0] way_state,  // only PEND and VALID are told apart here
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [255:0] way_pinned,
    input wire [255:0] way_rdo_due,
    input wire [255:0] way_yield,
    input wire [255:0] er_quarantine,

    // CONFIGURATION
    input wire        cfg_scrub_en,
    input wire [15:0] cfg_scrub_interval,

    // LIMITS AND CHOICE
    output wire [7:0] ca_rd_ok,
    output wire [7:0] ca_wr_ok_int,
    output wire [7:0] ca_wr_ok_fp,
    output wire       ca_cmp_ok_int,
    output wire       ca_cmp_ok_fp,
    output wire       ca_fill_ready,
    output wire       ca_rdo_ready,
    output wire [1:0] sel_kind,
    output wire [7:0] scrub_ptr,
    output wire [6:0] inflight
);

  `include "rfa_defs.vh"

  // WAY STATES
  localparam [2:0] WS_PEND = 3'd1;
  localparam [2:0] WS_VALID = 3'd2;

  // PSEUDO-OPERATIONS
  localparam [1:0] PS_NONE = 2'd0;
  localparam [1:0] PS_FILL = 2'd1;
  localparam [1:0] PS_RDO = 2'd2;
  localparam [1:0] PS_SCRUB = 2'd3;

  // RESERVATION WINDOW
  // Slot k is the cycle k after the current one. An atomic picked now reads in slot 2 and
  // writes in slot 7 (integer) or 9 (FADD). A pseudo-operation chosen now is picked in the
  // next cycle, so it reads or fills in slot 3 and a scrub rewrites in slot 6.
  localparam integer SLOTS = 10;
  localparam integer K_RD = 2;
  localparam integer K_WR_INT = 7;
  localparam integer K_WR_FP = 9;
  localparam integer K_PS = 3;
  localparam integer K_SCRUB_WR = 6;
  localparam integer K_CLAIM = 8;


  wire [        2:0] is_bank1 = is_bank + 3'd1;

  // RESERVATION SHIFT REGISTER
  reg  [SLOTS*8-1:0] resv_reg;  // bank slots taken
  reg  [SLOTS*8-1:0] own_reg;  // slots held by a blocked fill or read-out
  reg  [  SLOTS-1:0] cmp_reg;  // completion slots taken
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [SLOTS*8-1:0] busy_now;  // slot 0 is kept so that the index is the distance
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [  SLOTS-1:0] cmp_now;
  reg  [SLOTS*8-1:0] own_next;
  reg  [        7:0] is_rd_mask;
  reg  [        7:0] is_wr_mask;
  reg  [        7:0] q3_mask;
  reg  [        6:0] inflight_reg;  // atomics issued and not completed
  wire [        7:0] inflight_now = {1'b0, inflight_reg} + {7'd0, is_valid};
  wire               cq_room = {1'b0, rs_cq_free} > inflight_now;

  always @(*) begin
    is_rd_mask = 8'd0;
    is_wr_mask = 8'd0;
    if (is_valid) begin
      is_rd_mask = (is_skip_read[0] ? 8'd0 : (8'd1 << is_bank)) |
          ((is_two && !is_skip_read[1]) ? (8'd1 << is_bank1) : 8'd0);
      is_wr_mask = (8'd1 << is_bank) | (is_two ? (8'd1 << is_bank1) : 8'd0);
    end
    case (q3_kind)
      PS_FILL: q3_mask = q3_beat ? 8'hF0 : 8'h0F;
      PS_RDO, PS_SCRUB: q3_mask = 8'hFF;
      default: q3_mask = 8'h00;
    endcase

    busy_now = resv_reg;
    busy_now[1*8+:8] = busy_now[1*8+:8] | is_rd_mask;
    busy_now[(K_WR_INT-1)*8+:8] = busy_now[(K_WR_INT-1)*8+:8] | (is_fp ? 8'd0 : is_wr_mask);
    busy_now[(K_WR_FP-1)*8+:8] = busy_now[(K_WR_FP-1)*8+:8] | (is_fp ? is_wr_mask : 8'd0);
    busy_now[(K_PS-1)*8+:8] = busy_now[(K_PS-1)*8+:8] | q3_mask;
    if (q3_kind == PS_SCRUB) begin
      busy_now[(K_SCRUB_WR-1)*8+:8] = 8'hFF;
    end

    cmp_now = cmp_reg;
    cmp_now[K_WR_INT-1] = cmp_now[K_WR_INT-1] || (is_valid && !is_fp);
    cmp_now[K_WR_FP-1] = cmp_now[K_WR_FP-1] || (is_valid && is_fp);
  end

  assign ca_rd_ok = ~(busy_now[K_RD*8+:8] | own_reg[K_RD*8+:8]);
  assign ca_wr_ok_int = ~(busy_now[K_WR_INT*8+:8] | own_reg[K_WR_INT*8+:8]);
  assign ca_wr_ok_fp = ~(busy_now[K_WR_FP*8+:8] | own_reg[K_WR_FP*8+:8]);
  assign ca_cmp_ok_int = !cmp_now[K_WR_INT] && cq_room;
  assign ca_cmp_ok_fp = !cmp_now[K_WR_FP] && cq_room;

  // PSEUDO-OPERATION CHOICE
  // Priority is fill, read-out, then scrub. Atomics sit between read-outs and scrub
  // because their slots were taken before this choice.
  wire [7:0] fill_mask = co_fill_beat ? 8'hF0 : 8'h0F;
  wire [7:0] ps_slot = busy_now[K_PS*8+:8];
  wire [7:0] scrub_slot = busy_now[K_SCRUB_WR*8+:8] | own_reg[K_SCRUB_WR*8+:8]
                          | ps_slot | own_reg[K_PS*8+:8];

  wire fill_ready_but_slot = co_fill_valid && !way_rdo_due[fill_index];
  wire rdo_state_pend = (way_state[rdo_index*3+:3] == WS_PEND);
  wire rdo_ready_but_slot = co_rdo_valid && (!rdo_state_pend || way_rdo_due[rdo_index])
                            && !rdo_way_busy;
  wire fill_go = fill_ready_but_slot && ((ps_slot & fill_mask) == 8'd0);
  wire rdo_go = rdo_ready_but_slot && (ps_slot == 8'd0);

  reg [7:0] scrub_ptr_reg;
  reg scrub_due_reg;
  reg [15:0] scrub_count_reg;
  wire scrub_candidate = (way_state[scrub_ptr_reg*3+:3] == WS_VALID) && !way_pinned[scrub_ptr_reg]
                         && !er_quarantine[scrub_ptr_reg] && !way_yield[scrub_ptr_reg]
                         && !scrub_way_busy;
  wire scrub_go = scrub_due_reg && scrub_candidate && (scrub_slot == 8'd0);

  reg [1:0] sel_kind_next;
  always @(*) begin
    if (fill_go) begin
      sel_kind_next = PS_FILL;
    end else if (rdo_go) begin
      sel_kind_next = PS_RDO;
    end else if (scrub_go) begin
      sel_kind_next = PS_SCRUB;
    end else begin
      sel_kind_next = PS_NONE;
    end
  end

  assign ca_fill_ready = fill_go;
  assign ca_rdo_ready  = rdo_go && !fill_go;

  // A blocked fill or read-out claims its banks eight cycles ahead. No atomic picked
  // from the next cycle on can take that slot, and the claim is used five cycles later.
  reg [7:0] claim_mask;
  always @(*) begin
    claim_mask = 8'd0;
    if (fill_ready_but_slot && !fill_go) begin
      claim_mask = fill_mask;
    end else if (!fill_ready_but_slot && rdo_ready_but_slot && !rdo_go) begin
      claim_mask = 8'hFF;
    end
    if ((own_reg != {SLOTS * 8{1'b0}}) || ((busy_now[K_CLAIM*8+:8] & claim_mask) != 8'd0)) begin
      claim_mask = 8'd0;
    end
    own_next = {8'd0, own_reg[SLOTS*8-1:8]};
    own_next[(K_CLAIM-1)*8+:8] = own_next[(K_CLAIM-1)*8+:8] | claim_mask;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      resv_reg     <= {SLOTS * 8{1'b0}};
      own_reg      <= {SLOTS * 8{1'b0}};
      cmp_reg      <= {SLOTS{1'b0}};
      inflight_reg <= 7'd0;
    end else begin
      resv_reg     <= {8'd0, busy_now[SLOTS*8-1:8]};
      own_reg      <= own_next;
      cmp_reg      <= {1'b0, cmp_now[SLOTS-1:1]};
      inflight_reg <= inflight_reg + {6'd0, is_valid} - {6'd0, xr_valid};
    end
  end

  // SCRUB POINTER AND INTERVAL
  wire scrub_active = cfg_scrub_en && (cfg_scrub_interval != 16'd0);
  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_ptr_reg   <= 8'd0;
      scrub_due_reg   <= 1'b0;
      scrub_count_reg <= 16'd0;
    end else if (!scrub_active) begin
      scrub_due_reg   <= 1'b0;
      scrub_count_reg <= cfg_scrub_interval;
    end else if (scrub_due_reg) begin
      if ((sel_kind_next == PS_SCRUB) || !scrub_candidate) begin
        scrub_due_reg   <= 1'b0;
        scrub_ptr_reg   <= scrub_ptr_reg + 8'd1;
        scrub_count_reg <= cfg_scrub_interval;
      end
    end else if (scrub_count_reg <= 16'd1) begin
      scrub_due_reg <= 1'b1;
    end else begin
      scrub_count_reg <= scrub_count_reg - 16'd1;
    end
  end

  assign sel_kind  = sel_kind_next;
  assign scrub_ptr = scrub_ptr_reg;
  assign inflight  = inflight_reg;

endmodule
