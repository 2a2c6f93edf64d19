// Snoop slots of the coherence agent and the m_snprsp sender.
`include "rfa_widths.vh"
module rfa_coh_snp #(
    parameter integer SNPRSP_CREDITS = `RFA_SNPRSP_CREDITS,
    parameter integer NUM_MB         = `RFA_NUM_MB,
    parameter integer MB_INDEX_W     = (NUM_MB > 1) ? $clog2(NUM_MB) : 1,
    parameter integer NUM_SLOT       = `RFA_NUM_SNP_SLOT,
    parameter integer SLOT_W         = $clog2(NUM_SLOT),
    parameter integer SNOOP_KIND_W   = `RFA_SNOOP_KIND_W,
    parameter integer HOME_TYPE_W    = `RFA_HOME_TYPE_W
) (
    input wire clk,
    input wire rst_n,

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

    // TAG STAGE LOOKUP
    output wire                    co_snp_valid,
    output wire [ `RFA_LINE_W-1:0] co_snp_line,
    input  wire [SNOOP_KIND_W-1:0] ca_snp_kind,
    input  wire [  `RFA_SET_W-1:0] ca_snp_set,
    input  wire [  `RFA_WAY_W-1:0] ca_snp_way,

    output wire [`RFA_LINE_W-1:0] match_line,

    // WRITEBACK SLOT MATCH AND STATE
    input wire                  lk_wb_hit,   // comb, for match_line
    input wire [MB_INDEX_W-1:0] lk_wb_slot,
    input wire [    NUM_MB-1:0] wb_free,
    input wire [    NUM_MB-1:0] wb_filled,
    input wire [    NUM_MB-1:0] wb_dirty,

    // WRITEBACK RAM READS
    output wire                               snp_rd_req,
    output wire [             MB_INDEX_W-1:0] snp_rd_wb,
    output wire [                 SLOT_W-1:0] snp_rd_slot,
    input  wire                               snp_rd_grant,
    input  wire                               dec_snp_valid,
    input  wire [                 SLOT_W-1:0] dec_snp_slot,
    input  wire                               dec_beat,
    input  wire [            `RFA_BEAT_W-1:0] dec_data,
    input  wire [`RFA_BEAT_W/`RFA_GRAN_W-1:0] dec_poison,

    // HOLDS
    output wire [                        NUM_SLOT-1:0] snp_hold_req,
    output wire [NUM_SLOT*(`RFA_SET_W+`RFA_WAY_W)-1:0] snp_hold_set_way,    // {set, way} per slot
    input  wire [                        NUM_SLOT-1:0] snp_hold_ack,
    input  wire                                        tr_hold_done_valid,
    input  wire [                      `RFA_SET_W-1:0] tr_hold_done_set,
    input  wire [                      `RFA_WAY_W-1:0] tr_hold_done_way,

    // READ-OUTS
    output wire [NUM_SLOT-1:0] snp_look,  // the slot is in the tag stage this cycle
    output wire [NUM_SLOT-1:0] snp_rdo_req,
    input wire [NUM_SLOT-1:0] snp_fill_wait,  // a miss buffer still fills the slot's way
    input wire [NUM_SLOT-1:0] snp_rdo_ack,
    input wire [NUM_SLOT-1:0] snp_rdo_taken,  // the cache took the slot's read-out
    input wire ca_rdo_data_valid,
    input wire [`RFA_MB_W:0] ca_rdo_dest,
    input wire [`RFA_LINE_BYTES*8-1:0] ca_rdo_data,
    input wire [`RFA_NUM_BANK-1:0] ca_rdo_poison,
    input wire ca_rdo_dirty,

    // ERRORS
    output wire                     snp_par_err,
    output wire [  HOME_TYPE_W-1:0] snp_err_type,
    output wire [`RFA_SNP_ID_W-1:0] snp_err_id
);

  `include "rfa_defs.vh"

  localparam integer STATE_W = 3;
  localparam integer SET_WAY_W = RFA_SET_W + RFA_WAY_W;
  localparam integer LINE_DATA_W = RFA_LINE_BYTES * 8;
  localparam integer BEAT_GRAN = RFA_BEAT_W / RFA_GRAN_W;
  localparam integer RDO_SNOOP_BIT = RFA_MB_W;
  localparam integer SYNC_IDLE_W = 16;

  // SNOOP SLOT STATES
  localparam [STATE_W-1:0] SS_FREE = 0;
  localparam [STATE_W-1:0] SS_NEW = 1;  // waiting for the tag stage
  localparam [STATE_W-1:0] SS_LOOK = 2;  // presented, then waiting one cycle for the result
  localparam [STATE_W-1:0] SS_WB_WAIT = 3;  // writeback slot hit, slot not yet filled
  localparam [STATE_W-1:0] SS_WB_READ = 4;  // reading the writeback slot
  localparam [STATE_W-1:0] SS_HOLD = 5;  // chain runs out its budget
  localparam [STATE_W-1:0] SS_RDO = 6;  // line read-out asked or in flight
  localparam [STATE_W-1:0] SS_ANSWER = 7;

  // TAG STAGE ANSWERS
  // MISS and GONE are answered without data, as is any other code.
  localparam [SNOOP_KIND_W-1:0] KIND_IDLE = RFA_SK_IDLE;
  localparam [SNOOP_KIND_W-1:0] KIND_CHAIN = RFA_SK_CHAIN;
  localparam [SNOOP_KIND_W-1:0] KIND_PEND = RFA_SK_PEND;

  // SLOT STATE
  reg [     STATE_W-1:0] state_reg    [0:NUM_SLOT-1];
  reg [     STATE_W-1:0] state_next   [0:NUM_SLOT-1];
  reg                    type_reg     [0:NUM_SLOT-1];
  reg [RFA_SNP_ID_W-1:0] id_reg       [0:NUM_SLOT-1];
  reg [  RFA_LINE_W-1:0] line_reg     [0:NUM_SLOT-1];
  reg [   RFA_SET_W-1:0] set_reg      [0:NUM_SLOT-1];
  reg [   RFA_WAY_W-1:0] way_reg      [0:NUM_SLOT-1];
  reg [  MB_INDEX_W-1:0] wb_reg       [0:NUM_SLOT-1];
  reg                    hold_sent_reg[0:NUM_SLOT-1];
  reg                    hold_pend_reg[0:NUM_SLOT-1];
  reg                    rdo_pend_reg [0:NUM_SLOT-1];
  reg                    rdo_due_reg  [0:NUM_SLOT-1];
  reg                    data_flag_reg[0:NUM_SLOT-1];
  reg                    dirty_reg    [0:NUM_SLOT-1];
  reg [ LINE_DATA_W-1:0] data_reg     [0:NUM_SLOT-1];
  reg [RFA_NUM_BANK-1:0] poison_reg   [0:NUM_SLOT-1];

  // SLOT VECTORS
  reg [    NUM_SLOT-1:0] slot_free;
  reg [    NUM_SLOT-1:0] slot_new;
  reg [    NUM_SLOT-1:0] slot_look;
  reg [    NUM_SLOT-1:0] slot_answer;
  reg [    NUM_SLOT-1:0] slot_wb_read;

  always @(*) begin : p_slot_vectors
    integer i;
    for (i = 0; i < NUM_SLOT; i = i + 1) begin
      slot_free[i]    = (state_reg[i] == SS_FREE);
      slot_new[i]     = (state_reg[i] == SS_NEW);
      slot_look[i]    = (state_reg[i] == SS_LOOK);
      slot_answer[i]  = (state_reg[i] == SS_ANSWER);
      slot_wb_read[i] = (state_reg[i] == SS_WB_READ);
    end
  end

  function [SLOT_W-1:0] lowest_slot;
    input [NUM_SLOT-1:0] vector;
    integer k;
    begin
      lowest_slot = {SLOT_W{1'b0}};
      for (k = NUM_SLOT - 1; k >= 0; k = k - 1) begin
        if (vector[k]) lowest_slot = k[SLOT_W-1:0];
      end
    end
  endfunction

  // Round-robin pick, starting after the slot served last.
  function [SLOT_W-1:0] next_slot;
    input [NUM_SLOT-1:0] vector;
    input [SLOT_W-1:0] last;
    reg [NUM_SLOT-1:0] after;
    integer k;
    begin
      for (k = 0; k < NUM_SLOT; k = k + 1) begin
        after[k] = vector[k] && (k[SLOT_W-1:0] > last);
      end
      next_slot = (|after) ? lowest_slot(after) : lowest_slot(vector);
    end
  endfunction

  wire [    SLOT_W-1:0] arrive_slot = lowest_slot(slot_free);

  // TAG STAGE LOOKUP
  // One snoop per cycle goes to the tag stage from registers, and the tag stage registers
  // its answer, so the slot takes it one cycle later. The next snoop may be presented in
  // that cycle, and match_slot_reg keeps which slot the answer belongs to.
  reg                   look_valid_reg;
  reg  [    SLOT_W-1:0] look_slot_reg;
  reg  [RFA_LINE_W-1:0] look_line_reg;
  reg                   match_valid_reg;
  reg  [    SLOT_W-1:0] match_slot_reg;
  wire                  look_pick = |slot_new;
  wire [    SLOT_W-1:0] look_pick_slot = lowest_slot(slot_new);

  always @(posedge clk) begin
    if (!rst_n) begin
      look_valid_reg  <= 1'b0;
      look_slot_reg   <= {SLOT_W{1'b0}};
      match_valid_reg <= 1'b0;
      match_slot_reg  <= {SLOT_W{1'b0}};
    end else begin
      look_valid_reg  <= look_pick;
      look_slot_reg   <= look_pick_slot;
      match_valid_reg <= look_valid_reg;
      match_slot_reg  <= look_slot_reg;
    end
  end

  always @(posedge clk) begin
    look_line_reg <= line_reg[look_pick_slot];
  end

  reg [NUM_SLOT-1:0] slot_match;
  always @(*) begin : p_slot_match
    integer i;
    for (i = 0; i < NUM_SLOT; i = i + 1) begin
      slot_match[i] = slot_look[i] && match_valid_reg && (match_slot_reg == i[SLOT_W-1:0]);
    end
  end

  assign co_snp_valid = look_valid_reg;
  assign co_snp_line  = look_line_reg;
  assign snp_look     = slot_match;
  assign match_line   = line_reg[match_slot_reg];

  // WRITEBACK RAM READ REQUEST
  reg                rd_busy_reg    [0:NUM_SLOT-1];  // both beats asked, data on its way

  reg [NUM_SLOT-1:0] slot_rd_wanted;
  always @(*) begin : p_read_wanted
    integer i;
    for (i = 0; i < NUM_SLOT; i = i + 1) begin
      slot_rd_wanted[i] = slot_wb_read[i] && !rd_busy_reg[i];
    end
  end

  reg  [SLOT_W-1:0] rd_last_reg;
  wire [SLOT_W-1:0] rd_slot = next_slot(slot_rd_wanted, rd_last_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_last_reg <= {SLOT_W{1'b0}};
    end else if (snp_rd_req && snp_rd_grant) begin
      rd_last_reg <= rd_slot;
    end
  end

  assign snp_rd_req  = |slot_rd_wanted;
  assign snp_rd_slot = rd_slot;
  assign snp_rd_wb   = wb_reg[rd_slot];

  // M_SNPRSP SENDER
  // Answers are served round-robin. A lowest-slot pick lets a stream of snoops through one
  // slot hold back the answer of a held snoop in another without bound.
  reg               send_active_reg;
  reg  [SLOT_W-1:0] send_slot_reg;
  reg               send_beat_reg;
  wire              credit_ok;
  wire [SLOT_W-1:0] send_pick = next_slot(slot_answer, send_slot_reg);
  wire [SLOT_W-1:0] send_slot = send_active_reg ? send_slot_reg : send_pick;
  wire              send_beat = send_active_reg ? send_beat_reg : 1'b0;
  wire              send_want = send_active_reg || (|slot_answer);
  wire              send_commit = send_want && credit_ok;
  wire              send_last = send_commit && (!data_flag_reg[send_slot] || send_beat);

  always @(posedge clk) begin
    if (!rst_n) begin
      send_active_reg <= 1'b0;
      send_slot_reg   <= {SLOT_W{1'b0}};
      send_beat_reg   <= 1'b0;
    end else if (send_commit) begin
      send_active_reg <= !send_last;
      send_slot_reg   <= send_slot;
      send_beat_reg   <= !send_last;
    end
  end

  // RESPONSE FLIT
  reg [RFA_SNPRSP_W-1:0] flit_next;
  always @(*) begin
    flit_next = {RFA_SNPRSP_W{1'b0}};
    flit_next[RFA_SNPRSP_ID_LSB+:RFA_SNP_ID_W] = id_reg[send_slot];
    if (data_flag_reg[send_slot]) begin
      flit_next[RFA_SNPRSP_DATA_FLAG_LSB] = 1'b1;
      flit_next[RFA_SNPRSP_BEAT_LSB] = send_beat;
      flit_next[RFA_SNPRSP_DIRTY_LSB] = dirty_reg[send_slot];
      flit_next[RFA_SNPRSP_DATA_LSB+:RFA_BEAT_W] = send_beat ? data_reg[send_slot][RFA_BEAT_W+:RFA_BEAT_W]
                                                             : data_reg[send_slot][0+:RFA_BEAT_W];
      flit_next[RFA_SNPRSP_POISON_LSB+:BEAT_GRAN] = send_beat ? poison_reg[send_slot][BEAT_GRAN+:BEAT_GRAN]
                                                              : poison_reg[send_slot][0+:BEAT_GRAN];
    end
  end

  // The channel has no SYNC flits, so the timer input is tied off and the count is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RFA_CNT_W-1:0] snprsp_sent;
  /* verilator lint_on UNUSEDSIGNAL */

  rfa_link_tx #(
      .FLIT_W    (RFA_SNPRSP_W),
      .CREDITS   (SNPRSP_CREDITS),
      .IDLE_W    (SYNC_IDLE_W),
      .SYNC_FLITS(0)
  ) u_snprsp_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .has_credit   (credit_ok),
      .send         (send_commit),
      .send_flit    (flit_next),
      .cfg_sync_idle({SYNC_IDLE_W{1'b0}}),
      .sync_count   (snprsp_sent),
      .sync_flit    ({RFA_SNPRSP_W{1'b0}}),
      .m_valid      (m_snprsp_valid),
      .m_flit       (m_snprsp_flit),
      .m_par        (m_snprsp_par),
      .m_credit     (m_snprsp_credit)
  );

  // SNOOP LINK
  // A snoop's credit goes back when its slot frees, and at once when it is dropped.
  wire arrive_good;
  wire arrive_drop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RFA_SNP_PAR_W-1:0] arrive_slice_err;  // any slice drops the snoop
  /* verilator lint_on UNUSEDSIGNAL */

  rfa_link_rx #(
      .FLIT_W     (RFA_SNP_W),
      .CREDITS    (NUM_SLOT),
      .DROP_BAD   (1),
      .DROP_CREDIT(1)
  ) u_snp_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_snp_valid),
      .s_flit      (s_snp_flit),
      .s_par       (s_snp_par),
      .s_credit    (s_snp_credit),
      .rx_valid    (arrive_good),
      .rx_slice_err(arrive_slice_err),
      .rx_drop     (arrive_drop),
      .rx_free     (send_last)
  );

  // READ-OUT RETURN
  // A line is taken only by a slot whose read-out the cache has taken and not yet answered.
  // Any other snoop line return is ignored, so a stray return can neither answer a snoop
  // early nor leave its read-out request behind.
  wire              rdo_for_snoop = ca_rdo_data_valid && ca_rdo_dest[RDO_SNOOP_BIT]
                               && (ca_rdo_dest[RDO_SNOOP_BIT-1:SLOT_W] == {(RFA_MB_W - SLOT_W) {1'b0}});
  wire [SLOT_W-1:0] rdo_slot = ca_rdo_dest[SLOT_W-1:0];
  reg [NUM_SLOT-1:0] slot_line_back;

  always @(*) begin : p_line_back
    integer i;
    for (i = 0; i < NUM_SLOT; i = i + 1) begin
      slot_line_back[i] = rdo_for_snoop && (rdo_slot == i[SLOT_W-1:0]) && rdo_due_reg[i];
    end
  end

  // SLOT UPDATE
  always @(*) begin : p_slot_next
    integer i;
    for (i = 0; i < NUM_SLOT; i = i + 1) begin
      state_next[i] = state_reg[i];
      case (state_reg[i])
        SS_NEW: begin
          if (look_pick && (look_pick_slot == i[SLOT_W-1:0])) begin
            state_next[i] = SS_LOOK;
          end
        end
        SS_LOOK: begin
          if (!slot_match[i]) begin
            state_next[i] = SS_LOOK;
          end else if (lk_wb_hit) begin
            state_next[i] = SS_WB_WAIT;
          end else if (ca_snp_kind == KIND_IDLE) begin
            state_next[i] = SS_RDO;
          end else if ((ca_snp_kind == KIND_CHAIN) || (ca_snp_kind == KIND_PEND)) begin
            state_next[i] = SS_HOLD;
          end else begin
            state_next[i] = SS_ANSWER;
          end
        end
        SS_WB_WAIT: begin
          // The home node holds WB_ACK behind older snoops of the line, so a slot freed
          // here means the line is gone and the snoop is answered as a miss.
          if (wb_free[wb_reg[i]]) begin
            state_next[i] = SS_ANSWER;
          end else if (wb_filled[wb_reg[i]]) begin
            if ((type_reg[i] == RFA_SNP_INV_RET_DIRTY) || wb_dirty[wb_reg[i]]) begin
              state_next[i] = SS_WB_READ;
            end else begin
              state_next[i] = SS_ANSWER;
            end
          end
        end
        SS_WB_READ: begin
          if (dec_snp_valid && (dec_snp_slot == i[SLOT_W-1:0]) && dec_beat) begin
            state_next[i] = SS_ANSWER;
          end
        end
        SS_HOLD: begin
          if (hold_sent_reg[i] && tr_hold_done_valid && (tr_hold_done_set == set_reg[i])
              && (tr_hold_done_way == way_reg[i])) begin
            state_next[i] = SS_RDO;
          end
        end
        SS_RDO: begin
          if (slot_line_back[i]) begin
            state_next[i] = SS_ANSWER;
          end
        end
        SS_ANSWER: begin
          if (send_last && (send_slot == i[SLOT_W-1:0])) begin
            state_next[i] = SS_FREE;
          end
        end
        default: begin
          if (arrive_good && (arrive_slot == i[SLOT_W-1:0])) begin
            state_next[i] = SS_NEW;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin : p_slot_update
    integer i;
    for (i = 0; i < NUM_SLOT; i = i + 1) begin
      if (!rst_n) begin
        state_reg[i]     <= SS_FREE;
        hold_pend_reg[i] <= 1'b0;
        hold_sent_reg[i] <= 1'b0;
        rdo_pend_reg[i]  <= 1'b0;
        rdo_due_reg[i]   <= 1'b0;
        rd_busy_reg[i]   <= 1'b0;
      end else begin
        state_reg[i] <= state_next[i];

        // Hold request, then wait for the tracker
        if ((state_reg[i] == SS_LOOK) && (state_next[i] == SS_HOLD)) begin
          hold_pend_reg[i] <= 1'b1;
          hold_sent_reg[i] <= 1'b0;
        end else if (snp_hold_ack[i]) begin
          hold_pend_reg[i] <= 1'b0;
          hold_sent_reg[i] <= 1'b1;
        end

        // Read-out request
        if ((state_next[i] == SS_RDO) && (state_reg[i] != SS_RDO)) begin
          rdo_pend_reg[i] <= 1'b1;
        end else if (snp_rdo_ack[i]) begin
          rdo_pend_reg[i] <= 1'b0;
        end

        if ((state_reg[i] != SS_RDO) || slot_line_back[i]) begin
          rdo_due_reg[i] <= 1'b0;
        end else if (snp_rdo_taken[i]) begin
          rdo_due_reg[i] <= 1'b1;
        end

        // Writeback slot read
        if (state_reg[i] != SS_WB_READ) begin
          rd_busy_reg[i] <= 1'b0;
        end else if (snp_rd_grant && (rd_slot == i[SLOT_W-1:0])) begin
          rd_busy_reg[i] <= 1'b1;
        end
      end
    end
  end

  // SLOT FIELDS
  always @(posedge clk) begin : p_slot_fields
    integer i;
    for (i = 0; i < NUM_SLOT; i = i + 1) begin
      if ((state_reg[i] == SS_FREE) && arrive_good && (arrive_slot == i[SLOT_W-1:0])) begin
        type_reg[i] <= s_snp_flit[RFA_SNP_TYPE_LSB];
        id_reg[i]   <= s_snp_flit[RFA_SNP_ID_LSB+:RFA_SNP_ID_W];
        line_reg[i] <= s_snp_flit[RFA_SNP_LINE_LSB+:RFA_LINE_W];
      end

      if (slot_match[i]) begin
        set_reg[i]       <= ca_snp_set;
        way_reg[i]       <= ca_snp_way;
        wb_reg[i]        <= lk_wb_slot;
        data_flag_reg[i] <= 1'b0;
        dirty_reg[i]     <= 1'b0;
      end

      if ((state_reg[i] == SS_WB_WAIT) && wb_filled[wb_reg[i]]) begin
        data_flag_reg[i] <= (type_reg[i] == RFA_SNP_INV_RET_DIRTY) || wb_dirty[wb_reg[i]];
        dirty_reg[i]     <= wb_dirty[wb_reg[i]];
      end

      if ((state_reg[i] == SS_WB_READ) && dec_snp_valid && (dec_snp_slot == i[SLOT_W-1:0])) begin
        if (dec_beat) begin
          data_reg[i][RFA_BEAT_W+:RFA_BEAT_W] <= dec_data;
          poison_reg[i][BEAT_GRAN+:BEAT_GRAN] <= dec_poison;
        end else begin
          data_reg[i][0+:RFA_BEAT_W]  <= dec_data;
          poison_reg[i][0+:BEAT_GRAN] <= dec_poison;
        end
      end

      if ((state_reg[i] == SS_RDO) && slot_line_back[i]) begin
        data_reg[i]      <= ca_rdo_data;
        poison_reg[i]    <= ca_rdo_poison;
        dirty_reg[i]     <= ca_rdo_dirty;
        data_flag_reg[i] <= (type_reg[i] == RFA_SNP_INV_RET_DIRTY) || ca_rdo_dirty;
      end
    end
  end

  // REQUEST VECTORS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_SLOT*STATE_W-1:0] state_flat;  // read by the checker only
  wire [        NUM_SLOT-1:0] hold_sent_flat;  // read by the checker only
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;
  generate
    for (g = 0; g < NUM_SLOT; g = g + 1) begin : g_req
      assign state_flat[STATE_W*g+:STATE_W] = state_reg[g];
      assign hold_sent_flat[g] = hold_sent_reg[g];
      assign snp_hold_req[g] = hold_pend_reg[g];
      assign snp_rdo_req[g] = rdo_pend_reg[g] && !snp_fill_wait[g];
      assign snp_hold_set_way[SET_WAY_W*g+:SET_WAY_W] = {set_reg[g], way_reg[g]};
    end
  endgenerate

  // ERRORS
  assign snp_par_err  = arrive_drop;
  assign snp_err_type = {{(HOME_TYPE_W - 1) {1'b0}}, s_snp_flit[RFA_SNP_TYPE_LSB]};
  assign snp_err_id   = s_snp_flit[RFA_SNP_ID_LSB+:RFA_SNP_ID_W];

endmodule
