// Barrier table, monitors and the event link.
`include "rfa_widths.vh"
module rfa_sync #(
    parameter integer EVT_CREDITS = `RFA_EVT_CREDITS,
    parameter integer SYNC_IDLE_W = `RFA_SYNC_IDLE_W,
    parameter integer NUM_EVENT = `RFA_NUM_EVENT,  // fixed
    parameter integer BAR_OPND_W = `RFA_BAR_W + `RFA_GEN_W,  // derived, leave at default
    parameter integer MEMBER_W = `RFA_RID_W + 1  // derived, leave at default
) (
    input wire clk,
    input wire rst_n,

    // BARRIER OPERATIONS FROM INGRESS (I2)
    output reg                    sy_bar_ready,
    input  wire                   bo_valid,
    input  wire [ `RFA_RID_W-1:0] bo_rid,
    input  wire [ `RFA_SEQ_W-1:0] bo_seq,
    input  wire [ `RFA_OPC_W-1:0] bo_opc,
    input  wire [ BAR_OPND_W-1:0] bo_opnd,
    input  wire [`RFA_POOL_W-1:0] bo_pool,

    // BARRIER COMPLETIONS TO RESP
    output wire                     sy_cp_valid,
    output wire [   `RFA_RID_W-1:0] sy_cp_rid,
    output wire [   `RFA_SEQ_W-1:0] sy_cp_seq,
    output wire [  `RFA_POOL_W-1:0] sy_cp_pool,
    output wire [`RFA_STATUS_W-1:0] sy_cp_status,
    output wire [ `RFA_VALUE_W-1:0] sy_cp_value,
    input  wire                     rs_sy_cp_ready,

    // MEMBER COUNT STAGING
    input  wire                  cfg_bar_stage_valid,
    input  wire [`RFA_BAR_W-1:0] cfg_bar_stage_barrier,
    input  wire [  MEMBER_W-1:0] cfg_bar_stage_members,
    output wire                  sy_walk_done,
    output wire                  sy_stage_busy,

    // MONITORS
    input wire                            ca_mon_valid,
    input wire [          `RFA_RID_W-1:0] ca_mon_rid,
    input wire [          `RFA_SET_W-1:0] ca_mon_set,
    input wire [          `RFA_WAY_W-1:0] ca_mon_way,
    input wire [           NUM_EVENT-1:0] ca_ev_valid,
    input wire [NUM_EVENT*`RFA_SET_W-1:0] ca_ev_set,
    input wire [NUM_EVENT*`RFA_WAY_W-1:0] ca_ev_way,

    // EVENT LINK
    input  wire [   SYNC_IDLE_W-1:0] cfg_sync_idle,
    output wire                      m_evt_valid,
    output wire [    `RFA_EVT_W-1:0] m_evt_flit,
    output wire [`RFA_EVT_PAR_W-1:0] m_evt_par,
    input  wire                      m_evt_credit,

    // BARRIER RAM ERRORS
    output reg                        sy_ce,
    output reg                        sy_ue,
    output reg [`RFA_BAR_CHECK_W-1:0] sy_err_syndrome,
    output reg [      `RFA_BAR_W-1:0] sy_err_row
);

  `include "rfa_defs.vh"

  // SIZES
  localparam integer OP_LIMIT = 8;  // barrier ops held from bo_valid to completion
  localparam integer OP_CNT_W = $clog2(OP_LIMIT + 1);
  localparam integer OP_UNCOUNTED = 2;  // ops decided in I1 and not yet in the count
  localparam integer REL_DEPTH = 4;
  localparam integer REL_CNT_W = $clog2(REL_DEPTH + 1);
  localparam integer IN_W = RFA_RID_W + RFA_SEQ_W + RFA_POOL_W + 1 + RFA_BAR_W + RFA_GEN_W;
  localparam integer WORD_W = 1 + 2 * MEMBER_W + RFA_GEN_W;  // release, members, gen, arrived
  localparam integer CP_W = RFA_RID_W + RFA_SEQ_W + RFA_POOL_W + RFA_STATUS_W + WORD_W;
  localparam integer REL_W = RFA_BAR_W + RFA_GEN_W;
  localparam integer ROW_W = RFA_BAR_DATA_W + RFA_BAR_CHECK_W;

  localparam [OP_CNT_W-1:0] OP_ONE = {{(OP_CNT_W - 1) {1'b0}}, 1'b1};
  localparam [OP_CNT_W-1:0] OP_READY_MAX = OP_LIMIT[OP_CNT_W-1:0] - OP_UNCOUNTED[OP_CNT_W-1:0];
  localparam [REL_CNT_W-1:0] REL_ROOM = REL_DEPTH[REL_CNT_W-1:0];
  localparam [REL_CNT_W-1:0] REL_ONE = {{(REL_CNT_W - 1) {1'b0}}, 1'b1};
  localparam [MEMBER_W-1:0] MEMBER_ONE = {{(MEMBER_W - 1) {1'b0}}, 1'b1};
  localparam [MEMBER_W-1:0] MEMBER_ZERO = {MEMBER_W{1'b0}};

  // Barrier row fields.
  localparam integer B_MEMBERS = 0;
  localparam integer B_ARRIVED = B_MEMBERS + MEMBER_W;
  localparam integer B_GEN = B_ARRIVED + MEMBER_W;
  localparam integer B_STAGED = B_GEN + RFA_GEN_W;
  localparam integer B_STAGED_VALID = B_STAGED + MEMBER_W;

  // CLEARING WALK
  reg [RFA_BAR_W:0] walk_ptr_reg;
  wire walk_done = walk_ptr_reg[RFA_BAR_W];
  wire walk_done_next = walk_done || (&walk_ptr_reg[RFA_BAR_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_ptr_reg <= {(RFA_BAR_W + 1) {1'b0}};
    end else if (!walk_done) begin
      walk_ptr_reg <= walk_ptr_reg + 1'b1;
    end
  end

  assign sy_walk_done = walk_done;

  // OPERATIONS IN FLIGHT
  // Ingress decides in I1 from sy_bar_ready and the op arrives a cycle later, so the
  // ready flag leaves room for two ops that are not yet counted.
  reg [OP_CNT_W-1:0] op_count_reg;
  wire cp_pop = sy_cp_valid && rs_sy_cp_ready;
  wire [OP_CNT_W-1:0] op_count_next = op_count_reg + (bo_valid ? OP_ONE : {OP_CNT_W{1'b0}})
                                    - (cp_pop ? OP_ONE : {OP_CNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      op_count_reg <= {OP_CNT_W{1'b0}};
      sy_bar_ready <= 1'b0;
    end else begin
      op_count_reg <= op_count_next;
      sy_bar_ready <= walk_done_next && (op_count_next <= OP_READY_MAX);
    end
  end

  // INPUT QUEUE
  wire is_arrive = (bo_opc == RFA_OP_BAR_ARRIVE);
  wire [IN_W-1:0] in_head;
  wire in_full;
  wire in_empty;
  wire [OP_CNT_W-1:0] in_count;
  wire issue_op;

  rfa_fifo #(
      .DEPTH(OP_LIMIT),
      .WIDTH(IN_W)
  ) u_in_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(bo_valid),
      .push_data({
        bo_rid, bo_seq, bo_pool, is_arrive, bo_opnd[0+:RFA_BAR_W], bo_opnd[RFA_BAR_W+:RFA_GEN_W]
      }),
      .pop(issue_op),
      .head(in_head),
      .full(in_full),
      .empty(in_empty),
      .count(in_count)
  );

  wire [RFA_GEN_W-1:0] in_gen = in_head[0+:RFA_GEN_W];
  wire [RFA_BAR_W-1:0] in_bar = in_head[RFA_GEN_W+:RFA_BAR_W];
  wire in_arrive = in_head[RFA_GEN_W+RFA_BAR_W];
  wire [RFA_POOL_W-1:0] in_pool = in_head[RFA_GEN_W+RFA_BAR_W+1+:RFA_POOL_W];
  wire [RFA_SEQ_W-1:0] in_seq = in_head[RFA_GEN_W+RFA_BAR_W+1+RFA_POOL_W+:RFA_SEQ_W];
  wire [RFA_RID_W-1:0] in_rid = in_head[IN_W-1-:RFA_RID_W];

  // STAGING REQUEST
  reg stage_pending_reg;
  reg [RFA_BAR_W-1:0] stage_bar_reg;
  reg [MEMBER_W-1:0] stage_members_reg;
  wire issue_stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_pending_reg <= 1'b0;
    end else begin
      stage_pending_reg <= (stage_pending_reg && !issue_stage) || cfg_bar_stage_valid;
    end
  end

  always @(posedge clk) begin
    if (cfg_bar_stage_valid) begin
      stage_bar_reg     <= cfg_bar_stage_barrier;
      stage_members_reg <= cfg_bar_stage_members;
    end
  end

  // PIPELINE REGISTERS
  // R presents the read, P1 waits, P2 decodes and updates, W writes the row back.
  reg p1_valid_reg;
  reg p1_stage_reg;
  reg p1_arrive_reg;
  reg [RFA_BAR_W-1:0] p1_bar_reg;
  reg [RFA_GEN_W-1:0] p1_gen_reg;  // members for a staging op
  reg [RFA_RID_W-1:0] p1_rid_reg;
  reg [RFA_SEQ_W-1:0] p1_seq_reg;
  reg [RFA_POOL_W-1:0] p1_pool_reg;

  reg p2_valid_reg;
  reg p2_stage_reg;
  reg p2_arrive_reg;
  reg [RFA_BAR_W-1:0] p2_bar_reg;
  reg [RFA_GEN_W-1:0] p2_gen_reg;
  reg [RFA_RID_W-1:0] p2_rid_reg;
  reg [RFA_SEQ_W-1:0] p2_seq_reg;
  reg [RFA_POOL_W-1:0] p2_pool_reg;

  reg wr_valid_reg;
  reg wr_stage_reg;
  reg [RFA_BAR_W-1:0] wr_bar_reg;
  reg [RFA_BAR_DATA_W-1:0] wr_row_reg;

  reg hist_valid_reg;
  reg [RFA_BAR_W-1:0] hist_bar_reg;
  reg [RFA_BAR_DATA_W-1:0] hist_row_reg;

  // ISSUE
  // The write of W owns the port. A read also needs release room for every op that
  // could still push a release.
  wire [REL_CNT_W-1:0] rel_count;
  wire [REL_CNT_W-1:0] rel_need = (p1_valid_reg ? REL_ONE : {REL_CNT_W{1'b0}})
                                + (p2_valid_reg ? REL_ONE : {REL_CNT_W{1'b0}}) + REL_ONE;
  wire rel_room = ({1'b0, rel_count} + {1'b0, rel_need}) <= {1'b0, REL_ROOM};
  wire can_read = walk_done && !wr_valid_reg && rel_room;

  assign issue_stage = can_read && stage_pending_reg;
  assign issue_op    = can_read && !stage_pending_reg && !in_empty;
  wire issue = issue_stage || issue_op;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= issue;
      p2_valid_reg <= p1_valid_reg;
    end
  end

  always @(posedge clk) begin
    p1_stage_reg  <= issue_stage;
    p1_arrive_reg <= !issue_stage && in_arrive;
    p1_bar_reg    <= issue_stage ? stage_bar_reg : in_bar;
    p1_gen_reg    <= issue_stage ? stage_members_reg : in_gen;
    p1_rid_reg    <= in_rid;
    p1_seq_reg    <= in_seq;
    p1_pool_reg   <= in_pool;

    p2_stage_reg  <= p1_stage_reg;
    p2_arrive_reg <= p1_arrive_reg;
    p2_bar_reg    <= p1_bar_reg;
    p2_gen_reg    <= p1_gen_reg;
    p2_rid_reg    <= p1_rid_reg;
    p2_seq_reg    <= p1_seq_reg;
    p2_pool_reg   <= p1_pool_reg;
  end

  // BARRIER RAM
  wire [RFA_BAR_CHECK_W-1:0] wr_check;
  wire [ROW_W-1:0] ram_rdata;

  rfa_secded_enc #(
      .DATA_W (RFA_BAR_DATA_W),
      .CHECK_W(RFA_BAR_CHECK_W)
  ) u_bar_enc (
      .data (wr_row_reg),
      .check(wr_check)
  );

  wire ram_en = !walk_done || wr_valid_reg || issue;
  wire ram_we = !walk_done || wr_valid_reg;
  wire [RFA_BAR_W-1:0] ram_addr = !walk_done ? walk_ptr_reg[RFA_BAR_W-1:0]
                                : wr_valid_reg ? wr_bar_reg
                                : issue_stage ? stage_bar_reg : in_bar;
  wire [ROW_W-1:0] ram_wdata = !walk_done ? {ROW_W{1'b0}} : {wr_check, wr_row_reg};

  rfa_ram_sp #(
      .DEPTH(RFA_NUM_BAR),
      .WIDTH(ROW_W)
  ) u_bar_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // P2 DECODE AND FORWARDING
  // The read missed the writes of the two cycles before this one, so the row comes from
  // the write register or the one before it when either holds this barrier.
  wire [RFA_BAR_DATA_W-1:0] dec_row;
  wire [RFA_BAR_CHECK_W-1:0] dec_syndrome;
  wire dec_single;
  wire dec_double;

  rfa_secded_dec #(
      .DATA_W (RFA_BAR_DATA_W),
      .CHECK_W(RFA_BAR_CHECK_W)
  ) u_bar_dec (
      .data_in   (ram_rdata[RFA_BAR_DATA_W-1:0]),
      .check_in  (ram_rdata[ROW_W-1-:RFA_BAR_CHECK_W]),
      .data_out  (dec_row),
      .syndrome  (dec_syndrome),
      .single_err(dec_single),
      .double_err(dec_double)
  );

  wire fwd_wr = wr_valid_reg && (wr_bar_reg == p2_bar_reg);
  wire fwd_hist = hist_valid_reg && (hist_bar_reg == p2_bar_reg);
  wire ram_used = p2_valid_reg && !fwd_wr && !fwd_hist;
  wire row_ce = ram_used && dec_single;
  wire row_ue = ram_used && dec_double;
  wire [RFA_BAR_DATA_W-1:0] cur_row = fwd_wr ? wr_row_reg : (fwd_hist ? hist_row_reg : dec_row);

  wire [MEMBER_W-1:0] cur_members = cur_row[B_MEMBERS+:MEMBER_W];
  wire [MEMBER_W-1:0] cur_arrived = cur_row[B_ARRIVED+:MEMBER_W];
  wire [RFA_GEN_W-1:0] cur_gen = cur_row[B_GEN+:RFA_GEN_W];
  wire [MEMBER_W-1:0] cur_staged = cur_row[B_STAGED+:MEMBER_W];
  wire cur_staged_valid = cur_row[B_STAGED_VALID];

  // BARRIER UPDATE
  wire gen_match = (p2_gen_reg == cur_gen) && (cur_members != MEMBER_ZERO);
  wire last_arrival = (cur_arrived + MEMBER_ONE) == cur_members;
  wire counted = p2_arrive_reg && gen_match && !row_ue;
  wire release_now = counted && last_arrival;

  reg [RFA_BAR_DATA_W-1:0] new_row;
  reg row_write;
  reg [RFA_STATUS_W-1:0] op_status;

  always @(*) begin
    new_row   = cur_row;
    row_write = row_ce;
    op_status = RFA_ST_OK;
    if (p2_stage_reg) begin
      row_write = 1'b1;
      if (row_ue) begin
        new_row = {1'b0, MEMBER_ZERO, {RFA_GEN_W{1'b0}}, MEMBER_ZERO, p2_gen_reg};
      end else if (cur_arrived == MEMBER_ZERO) begin
        new_row = {1'b0, MEMBER_ZERO, cur_gen, MEMBER_ZERO, p2_gen_reg};
      end else begin
        new_row = {1'b1, p2_gen_reg, cur_gen, cur_arrived, cur_members};
      end
    end else if (row_ue) begin
      op_status = RFA_ST_POISONED;
    end else if (p2_arrive_reg && !gen_match) begin
      op_status = RFA_ST_CMP_FAIL;
    end else if (release_now) begin
      row_write = 1'b1;
      new_row = {
        1'b0, MEMBER_ZERO, cur_gen + 1'b1, MEMBER_ZERO, cur_staged_valid ? cur_staged : cur_members
      };
    end else if (counted) begin
      row_write = 1'b1;
      new_row[B_ARRIVED+:MEMBER_W] = cur_arrived + MEMBER_ONE;
    end
  end

  wire [WORD_W-1:0] op_word = (op_status == RFA_ST_POISONED) ? {WORD_W{1'b0}}
                            : {release_now, cur_members, cur_gen, cur_arrived};

  // WRITE REGISTER AND HISTORY
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg   <= 1'b0;
      hist_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg   <= p2_valid_reg && row_write;
      hist_valid_reg <= wr_valid_reg;
    end
  end

  always @(posedge clk) begin
    wr_stage_reg <= p2_stage_reg;
    wr_bar_reg   <= p2_bar_reg;
    wr_row_reg   <= new_row;
    hist_bar_reg <= wr_bar_reg;
    hist_row_reg <= wr_row_reg;
  end

  assign sy_stage_busy = stage_pending_reg || (p1_valid_reg && p1_stage_reg)
                      || (p2_valid_reg && p2_stage_reg) || (wr_valid_reg && wr_stage_reg);

  // ERROR REPORTS
  always @(posedge clk) begin
    if (!rst_n) begin
      sy_ce <= 1'b0;
      sy_ue <= 1'b0;
    end else begin
      sy_ce <= row_ce;
      sy_ue <= row_ue;
    end
  end

  always @(posedge clk) begin
    sy_err_syndrome <= dec_syndrome;
    sy_err_row      <= p2_bar_reg;
  end

  // COMPLETION QUEUE
  wire [CP_W-1:0] cp_head;
  wire cp_full;
  wire cp_empty;
  wire [OP_CNT_W-1:0] cp_count;
  wire cp_push = p2_valid_reg && !p2_stage_reg;

  rfa_fifo #(
      .DEPTH(OP_LIMIT),
      .WIDTH(CP_W)
  ) u_cp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cp_push),
      .push_data({p2_rid_reg, p2_seq_reg, p2_pool_reg, op_status, op_word}),
      .pop      (cp_pop),
      .head     (cp_head),
      .full     (cp_full),
      .empty    (cp_empty),
      .count    (cp_count)
  );

  assign sy_cp_valid  = !cp_empty;
  assign sy_cp_value  = {{(RFA_VALUE_W - WORD_W) {1'b0}}, cp_head[0+:WORD_W]};
  assign sy_cp_status = cp_head[WORD_W+:RFA_STATUS_W];
  assign sy_cp_pool   = cp_head[WORD_W+RFA_STATUS_W+:RFA_POOL_W];
  assign sy_cp_seq    = cp_head[WORD_W+RFA_STATUS_W+RFA_POOL_W+:RFA_SEQ_W];
  assign sy_cp_rid    = cp_head[CP_W-1-:RFA_RID_W];

  // RELEASE QUEUE
  wire [REL_W-1:0] rel_head;
  wire rel_full;
  wire rel_empty;
  wire rel_pop;

  rfa_fifo #(
      .DEPTH(REL_DEPTH),
      .WIDTH(REL_W)
  ) u_rel_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (p2_valid_reg && release_now),
      .push_data({p2_bar_reg, cur_gen}),
      .pop      (rel_pop),
      .head     (rel_head),
      .full     (rel_full),
      .empty    (rel_empty),
      .count    (rel_count)
  );

  // MONITORS
  wire wake_valid;
  wire [RFA_RID_W-1:0] wake_rid;
  wire wake_take;

  rfa_sync_mon u_mon (
      .clk         (clk),
      .rst_n       (rst_n),
      .ca_mon_valid(ca_mon_valid),
      .ca_mon_rid  (ca_mon_rid),
      .ca_mon_set  (ca_mon_set),
      .ca_mon_way  (ca_mon_way),
      .ca_ev_valid (ca_ev_valid),
      .ca_ev_set   (ca_ev_set),
      .ca_ev_way   (ca_ev_way),
      .wake_valid  (wake_valid),
      .wake_rid    (wake_rid),
      .wake_take   (wake_take)
  );

  // EVENT ARBITRATION
  // Releases go first, since their queue holds back the barrier pipeline.
  wire has_credit;
  assign rel_pop   = has_credit && !rel_empty;
  assign wake_take = has_credit && rel_empty && wake_valid;
  wire credited_send = rel_pop || wake_take;

  wire [RFA_EVT_W-1:0] send_flit = rel_pop ? {
    rel_head[0+:RFA_GEN_W], rel_head[RFA_GEN_W+:RFA_BAR_W], {RFA_RID_W{1'b0}}, RFA_EVT_RELEASE
  } : {{RFA_GEN_W{1'b0}}, {RFA_BAR_W{1'b0}}, wake_rid, RFA_EVT_WAKE};

  // EVENT LINK
  wire [RFA_GEN_W-1:0] sync_count;
  wire [RFA_EVT_W-1:0] sync_flit = {sync_count, {RFA_BAR_W{1'b0}}, {RFA_RID_W{1'b0}}, RFA_EVT_SYNC};

  rfa_link_tx #(
      .FLIT_W (RFA_EVT_W),
      .CREDITS(EVT_CREDITS),
      .IDLE_W (SYNC_IDLE_W),
      .COUNT_W(RFA_GEN_W)
  ) u_link (
      .clk          (clk),
      .rst_n        (rst_n),
      .has_credit   (has_credit),
      .send         (credited_send),
      .send_flit    (send_flit),
      .cfg_sync_idle(cfg_sync_idle),
      .sync_count   (sync_count),
      .sync_flit    (sync_flit),
      .m_valid      (m_evt_valid),
      .m_flit       (m_evt_flit),
      .m_par        (m_evt_par),
      .m_credit     (m_evt_credit)
  );

  // Queue fill levels are checked by the bound assertions only.
  wire unused_ok = &{1'b0, in_full, in_count, cp_full, cp_count, rel_full};

endmodule
