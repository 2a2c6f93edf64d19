// Request link, input buffer, decode and the admission decision.
`include "rfa_widths.vh"
module rfa_ingress #(
    parameter integer ENABLE_FP = 1,
    parameter integer ENABLE_CAS128 = 1,
    parameter integer ENABLE_SYNC = 1,
    parameter integer DQ_CLASS_W = `RFA_DQ_CLASS_W,
    parameter integer BAR_OPND_W = `RFA_BAR_W + `RFA_GEN_W  // derived, leave at default
) (
    input wire clk,
    input wire rst_n,

    // REQUEST LINK
    input  wire                      s_req_valid,
    input  wire [    `RFA_REQ_W-1:0] s_req_flit,
    input  wire [`RFA_REQ_PAR_W-1:0] s_req_par,
    output wire                      s_req_credit,

    // LOOKUP (I1)
    output wire                   lk_valid,
    output wire [`RFA_LINE_W-1:0] lk_line,
    output wire                   lk_alloc,

    // ALLOCATION (I2)
    input  wire                   tr_alloc_ok,
    output reg                    al_valid,
    output reg  [ `RFA_RID_W-1:0] al_rid,
    output reg  [ `RFA_SEQ_W-1:0] al_seq,
    output reg  [ `RFA_OPC_W-1:0] al_opc,
    output reg  [`RFA_SIZE_W-1:0] al_size,
    output reg  [`RFA_ADDR_W-1:0] al_addr,
    output reg  [`RFA_OPND_W-1:0] al_opnd,
    output reg  [`RFA_POOL_W-1:0] al_pool,

    // DEDUPLICATION (I1)
    output wire                   dq_valid,
    output wire [ `RFA_RID_W-1:0] dq_rid,
    output wire [ `RFA_SEQ_W-1:0] dq_seq,
    output wire [ `RFA_SEQ_W-1:0] dq_ack,
    output wire                   dq_ack_only,
    output wire                   dq_commit_new,
    output wire                   dq_commit_replay,
    input  wire [ DQ_CLASS_W-1:0] dd_class,
    input  wire                   dd_pool_ok,
    input  wire [`RFA_POOL_W-1:0] dd_pool_idx,
    input  wire                   dd_ack_err,
    input  wire                   dd_rpl_room,

    // BARRIER OPERATIONS (I2)
    input  wire                   sy_bar_ready,
    output reg                    bo_valid,
    output reg  [ `RFA_RID_W-1:0] bo_rid,
    output reg  [ `RFA_SEQ_W-1:0] bo_seq,
    output reg  [ `RFA_OPC_W-1:0] bo_opc,
    output reg  [ BAR_OPND_W-1:0] bo_opnd,
    output reg  [`RFA_POOL_W-1:0] bo_pool,

    // IMMEDIATE RESPONSES
    output reg                      ig_imm_valid,
    output reg  [   `RFA_RID_W-1:0] ig_imm_rid,
    output reg  [   `RFA_SEQ_W-1:0] ig_imm_seq,
    output reg  [`RFA_STATUS_W-1:0] ig_imm_status,
    input  wire                     rs_imm_ready,

    // ERROR PULSES
    output reg ig_par_err,   // flit dropped for parity
    output reg ig_prot_err,  // PROTOCOL_ERROR answered
    output reg ig_ack_err    // ack past a FREE or IN_FLIGHT slot
);

  `include "rfa_defs.vh"

  localparam [DQ_CLASS_W-1:0] CLASS_NEW = RFA_DQ_NEW;
  localparam [DQ_CLASS_W-1:0] CLASS_REPLAY = RFA_DQ_REPLAY;
  localparam [DQ_CLASS_W-1:0] CLASS_OUTSIDE = RFA_DQ_OUTSIDE;

  localparam integer BUF_W = RFA_REQ_W;
  localparam integer BALANCE_W = RFA_SEQ_W + 2;  // signed, room for a SYNC delta and a return
  localparam integer FIFO_CNT_W = $clog2(RFA_REQ_CREDITS + 1);
  localparam integer ALIGN_32_W = 2;  // address bits that must be zero
  localparam integer ALIGN_64_W = 3;
  localparam integer ALIGN_128_W = 4;

  // REQUEST LINK
  wire credited_in;
  wire [RFA_REQ_PAR_W-1:0] in_slice_err;
  wire in_par_drop;
  wire head_fire;

  rfa_link_rx #(
      .FLIT_W        (RFA_REQ_W),
      .CREDITS       (RFA_REQ_CREDITS),
      .DROP_BAD      (1),
      .DROP_CREDIT   (0),
      .CREDIT_SYNC   (1),
      .SYNC_TYPE_LSB (RFA_REQ_OPC_LSB),
      .SYNC_TYPE_W   (RFA_OPC_W),
      .SYNC_TYPE     (RFA_OP_SYNC),
      .SYNC_COUNT_LSB(RFA_REQ_SEQ_LSB),
      .COUNT_W       (RFA_SEQ_W),
      .BALANCE_W     (BALANCE_W)
  ) u_link_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_req_valid),
      .s_flit      (s_req_flit),
      .s_par       (s_req_par),
      .s_credit    (s_req_credit),
      .rx_valid    (credited_in),
      .rx_slice_err(in_slice_err),
      .rx_drop     (in_par_drop),
      .rx_free     (head_fire)
  );

  // INPUT BUFFER
  wire [BUF_W-1:0] fifo_head;
  wire fifo_full;
  wire fifo_empty;
  wire [FIFO_CNT_W-1:0] fifo_count;
  reg head_valid_reg;
  reg [BUF_W-1:0] head_reg;

  wire head_free = !head_valid_reg || head_fire;
  wire fifo_pop = head_free && !fifo_empty;
  wire bypass = credited_in && head_free && fifo_empty;
  wire fifo_push = credited_in && !bypass;

  rfa_fifo #(
      .DEPTH(RFA_REQ_CREDITS),
      .WIDTH(BUF_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fifo_push),
      .push_data(s_req_flit),
      .pop      (fifo_pop),
      .head     (fifo_head),
      .full     (fifo_full),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
    end else begin
      head_valid_reg <= fifo_pop || bypass || (head_valid_reg && !head_fire);
    end
  end

  always @(posedge clk) begin
    if (fifo_pop) begin
      head_reg <= fifo_head;
    end else if (bypass) begin
      head_reg <= s_req_flit;
    end
  end

  // DECODE (I1)
  wire [RFA_RID_W-1:0] rid = head_reg[RFA_REQ_RID_LSB+:RFA_RID_W];
  wire [RFA_SEQ_W-1:0] seq = head_reg[RFA_REQ_SEQ_LSB+:RFA_SEQ_W];
  wire [RFA_SEQ_W-1:0] ack = head_reg[RFA_REQ_ACK_LSB+:RFA_SEQ_W];
  wire [RFA_OPC_W-1:0] opc = head_reg[RFA_REQ_OPC_LSB+:RFA_OPC_W];
  wire [RFA_SIZE_W-1:0] size = head_reg[RFA_REQ_SIZE_LSB+:RFA_SIZE_W];
  wire [RFA_ADDR_W-1:0] addr = head_reg[RFA_REQ_ADDR_LSB+:RFA_ADDR_W];
  wire [RFA_OPND_W-1:0] opnd = head_reg[RFA_REQ_OPND_LSB+:RFA_OPND_W];

  wire is_int = (opc <= RFA_OP_LOAD);
  wire is_fadd = (opc == RFA_OP_FADD) && (ENABLE_FP != 0);
  wire is_cas128 = (opc == RFA_OP_CAS128) && (ENABLE_CAS128 != 0);
  wire is_mon = (opc == RFA_OP_MON_ARM) && (ENABLE_SYNC != 0);
  wire is_bar = ((opc == RFA_OP_BAR_ARRIVE) || (opc == RFA_OP_BAR_QUERY)) && (ENABLE_SYNC != 0);
  wire is_ack = (opc == RFA_OP_ACK);
  wire is_word_op = is_int || is_fadd || is_mon;

  reg align_ok;
  always @(*) begin
    case (size)
      RFA_SIZE_32: align_ok = (addr[0+:ALIGN_32_W] == {ALIGN_32_W{1'b0}});
      RFA_SIZE_64: align_ok = (addr[0+:ALIGN_64_W] == {ALIGN_64_W{1'b0}});
      RFA_SIZE_128: align_ok = (addr[0+:ALIGN_128_W] == {ALIGN_128_W{1'b0}});
      default: align_ok = 1'b0;
    endcase
  end

  wire word_ok = is_word_op && ((size == RFA_SIZE_32) || (size == RFA_SIZE_64));
  wire wide_ok = is_cas128 && (size == RFA_SIZE_128);
  wire bar_ok = is_bar && (size == RFA_SIZE_32) && (addr == {RFA_ADDR_W{1'b0}});
  wire line_legal = (word_ok || wide_ok) && align_ok;
  wire legal = line_legal || bar_ok;

  // ADMISSION (I1)
  wire flit_good = head_valid_reg;
  wire seq_op = flit_good && !is_ack;
  wire class_new = (dd_class == CLASS_NEW);
  wire class_replay = (dd_class == CLASS_REPLAY);
  wire class_outside = (dd_class == CLASS_OUTSIDE);
  wire resources_ok = dd_pool_ok && (bar_ok ? sy_bar_ready : tr_alloc_ok);

  wire admit = seq_op && class_new && legal && resources_ok;
  wire send_prot_err = seq_op && (class_outside || (class_new && !legal));
  wire send_retry = seq_op && class_new && legal && !resources_ok;
  wire need_imm = send_prot_err || send_retry;
  wire imm_room = !ig_imm_valid || rs_imm_ready;
  wire replay_wait = seq_op && class_replay && !dd_rpl_room;

  // Only the immediate path and the replay queue may hold the head, never a snoop.
  assign head_fire = head_valid_reg && !(need_imm && !imm_room) && !replay_wait;

  assign dq_valid = head_fire;
  assign dq_rid = rid;
  assign dq_seq = seq;
  assign dq_ack = ack;
  assign dq_ack_only = is_ack;
  assign dq_commit_new = admit;
  assign dq_commit_replay = seq_op && class_replay && dd_rpl_room;

  assign lk_valid = flit_good && line_legal;
  assign lk_line = addr[RFA_ADDR_W-1:RFA_ADDR_W-RFA_LINE_W];
  assign lk_alloc = admit && line_legal;

  // ALLOCATION REGISTER (I2)
  always @(posedge clk) begin
    if (!rst_n) begin
      al_valid <= 1'b0;
      bo_valid <= 1'b0;
    end else begin
      al_valid <= admit && line_legal;
      bo_valid <= admit && bar_ok;
    end
  end

  always @(posedge clk) begin
    if (admit) begin
      al_rid  <= rid;
      al_seq  <= seq;
      al_opc  <= opc;
      al_size <= size;
      al_addr <= addr;
      al_opnd <= opnd;
      al_pool <= dd_pool_idx;
      bo_rid  <= rid;
      bo_seq  <= seq;
      bo_opc  <= opc;
      bo_opnd <= opnd[BAR_OPND_W-1:0];
      bo_pool <= dd_pool_idx;
    end
  end

  // IMMEDIATE RESPONSE REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      ig_imm_valid <= 1'b0;
    end else begin
      ig_imm_valid <= (head_fire && need_imm) || (ig_imm_valid && !rs_imm_ready);
    end
  end

  always @(posedge clk) begin
    if (head_fire && need_imm) begin
      ig_imm_rid    <= rid;
      ig_imm_seq    <= seq;
      ig_imm_status <= send_prot_err ? RFA_ST_PROT_ERR : RFA_ST_RETRY;
    end
  end

  // ERROR PULSES
  always @(posedge clk) begin
    if (!rst_n) begin
      ig_par_err  <= 1'b0;
      ig_prot_err <= 1'b0;
      ig_ack_err  <= 1'b0;
    end else begin
      ig_par_err  <= in_par_drop;
      ig_prot_err <= head_fire && send_prot_err;
      ig_ack_err  <= dq_valid && dd_ack_err;
    end
  end

  // The buffer holds one flit beyond the credits, so its full flag only feeds assertions.
  // A parity error drops the whole flit, whichever slice it is in.
  wire unused_ok = &{1'b0, fifo_full, fifo_count, in_slice_err};

endmodule
