// Request link, input buffer, decode and the admission decision.
`include "rfa_widths.vh"
module rfa_ingress #(
    parameter integer ENABLE_FP = 1,
    parameter integer ENABLE_CAS128 = 1,
    parameter integer ENABLE_SYNC = 1,
    parameter integer DQ_CLASS_W = `RFA_DQ_CLASS_W,
    parameter integer RPL_FREE_W = `RFA_RPL_FREE_W,
    parameter integer BAR_OPND_W = `RFA_BAR_W + `RFA_GEN_W  // derived, leave at default
) (
    input wire clk,
    input wire rst_n,

    // REQUEST LINK
    input  wire                      s_req_valid,
    input  wire [    `RFA_REQ_W-1:0] s_req_flit,
    input  wire [`RFA_REQ_PAR_W-1:0] s_req_par,
    output wire                      s_req_credit,

    // LOOKUP (I1) AND ADMISSION (I2)
    output wire                   lk_valid,
    output wire [`RFA_LINE_W-1:0] lk_line,
    output wire                   lk_admit,
    output wire                   lk_alloc,

    // ALLOCATION (I3)
    input  wire                   tr_alloc_ok,
    input  wire                   tr_alloc_two_ok,
    output reg                    al_valid,
    output reg  [ `RFA_RID_W-1:0] al_rid,
    output reg  [ `RFA_SEQ_W-1:0] al_seq,
    output reg  [ `RFA_OPC_W-1:0] al_opc,
    output reg  [`RFA_SIZE_W-1:0] al_size,
    output reg  [`RFA_ADDR_W-1:0] al_addr,
    output reg  [`RFA_OPND_W-1:0] al_opnd,
    output reg  [`RFA_POOL_W-1:0] al_pool,

    // DEDUPLICATION (I1 ANSWER IN I2, COMMIT IN I3)
    output wire                   dq_valid,
    output wire [ `RFA_RID_W-1:0] dq_rid,
    output wire [ `RFA_SEQ_W-1:0] dq_seq,
    output wire [ `RFA_SEQ_W-1:0] dq_ack,
    input  wire [ DQ_CLASS_W-1:0] dd_class,
    input  wire                   dd_pool_ok,
    input  wire                   dd_pool_ok_taken,
    input  wire [`RFA_POOL_W-1:0] dd_pool_idx,
    input  wire                   dd_ack_err,
    input  wire [ RPL_FREE_W-1:0] dd_rpl_free,
    output reg                    dq_commit_new,
    output reg                    dq_commit_replay,
    output reg  [ `RFA_RID_W-1:0] dq_commit_rid,
    output reg  [ `RFA_SEQ_W-1:0] dq_commit_seq,
    output reg  [`RFA_POOL_W-1:0] dq_commit_pool,

    // BARRIER OPERATIONS (I3)
    input  wire                   sy_bar_ready,
    output reg                    bo_valid,
    output reg  [ `RFA_RID_W-1:0] bo_rid,
    output reg  [ `RFA_SEQ_W-1:0] bo_seq,
    output reg  [ `RFA_OPC_W-1:0] bo_opc,
    output reg  [ BAR_OPND_W-1:0] bo_opnd,
    output reg  [`RFA_POOL_W-1:0] bo_pool,

    // IMMEDIATE RESPONSES
    output wire                     ig_imm_valid,
    output wire [   `RFA_RID_W-1:0] ig_imm_rid,
    output wire [   `RFA_SEQ_W-1:0] ig_imm_seq,
    output wire [`RFA_STATUS_W-1:0] ig_imm_status,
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
  localparam integer IMM_CNT_W = $clog2(RFA_IMM_DEPTH + 1);
  localparam integer IMM_W = RFA_RID_W + RFA_SEQ_W + RFA_STATUS_W;
  localparam integer ALIGN_32_W = 2;  // address bits that must be zero
  localparam integer ALIGN_64_W = 3;
  localparam integer ALIGN_128_W = 4;
  localparam [IMM_CNT_W:0] IMM_ROOM = RFA_IMM_DEPTH[IMM_CNT_W:0];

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

  // INPUT BUFFER (I0)
  // The head register is I1 and moves on in every cycle it is valid. A flit is launched into
  // it only when the queues behind hold room for it and for the flits in I1 and I2.
  wire [BUF_W-1:0] fifo_head;
  wire fifo_full;
  wire fifo_empty;
  wire [FIFO_CNT_W-1:0] fifo_count;
  wire launch_ok;
  reg head_valid_reg;
  reg [BUF_W-1:0] head_reg;

  assign head_fire = head_valid_reg;

  wire fifo_pop = launch_ok && !fifo_empty;
  wire bypass = credited_in && launch_ok && fifo_empty;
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
      head_valid_reg <= fifo_pop || bypass;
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

  assign dq_valid = head_valid_reg;
  assign dq_rid   = rid;
  assign dq_seq   = seq;
  assign dq_ack   = ack;

  assign lk_valid = head_valid_reg && line_legal;
  assign lk_line  = addr[RFA_ADDR_W-1:RFA_ADDR_W-RFA_LINE_W];

  // I2 REGISTER
  reg                  i2_valid_reg;
  reg                  i2_ack_reg;
  reg                  i2_line_reg;  // a legal atomic, LOAD or MON_ARM
  reg                  i2_bar_reg;  // a legal barrier operation
  reg [ RFA_RID_W-1:0] i2_rid_reg;
  reg [ RFA_SEQ_W-1:0] i2_seq_reg;
  reg [ RFA_OPC_W-1:0] i2_opc_reg;
  reg [RFA_SIZE_W-1:0] i2_size_reg;
  reg [RFA_ADDR_W-1:0] i2_addr_reg;
  reg [RFA_OPND_W-1:0] i2_opnd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      i2_valid_reg <= 1'b0;
    end else begin
      i2_valid_reg <= head_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (head_valid_reg) begin
      i2_ack_reg  <= is_ack;
      i2_line_reg <= line_legal;
      i2_bar_reg  <= bar_ok;
      i2_rid_reg  <= rid;
      i2_seq_reg  <= seq;
      i2_opc_reg  <= opc;
      i2_size_reg <= size;
      i2_addr_reg <= addr;
      i2_opnd_reg <= opnd;
    end
  end

  // ADMISSION (I2)
  // Dedupe could not see the commit of the request one flit ahead, which is in I3 now. A
  // NEW request of the same (rid, seq) is a copy of it and is merged.
  wire seq_op = i2_valid_reg && !i2_ack_reg;
  wire line_op = i2_line_reg;
  wire copy_ahead = dq_commit_new && (dq_commit_rid == i2_rid_reg) && (dq_commit_seq == i2_seq_reg);
  wire class_new = (dd_class == CLASS_NEW) && !copy_ahead;
  wire class_replay = (dd_class == CLASS_REPLAY);
  wire class_outside = (dd_class == CLASS_OUTSIDE);
  wire legal = i2_line_reg || i2_bar_reg;
  wire pool_room = dq_commit_new ? dd_pool_ok_taken : dd_pool_ok;
  wire track_room = al_valid ? tr_alloc_two_ok : tr_alloc_ok;
  wire resources_ok = pool_room && (i2_bar_reg ? sy_bar_ready : track_room);

  wire admit = seq_op && class_new && legal && resources_ok;
  wire replay = seq_op && class_replay;
  wire send_prot_err = seq_op && (class_outside || (class_new && !legal));
  wire send_retry = seq_op && class_new && legal && !resources_ok;
  wire imm_push = send_prot_err || send_retry;

  // The same decision for an atomic, with the flags of other units last because they arrive
  // last.
  wire admit_early = seq_op && line_op && !copy_ahead;
  assign lk_admit = admit_early && (dd_class == CLASS_NEW) && pool_room && track_room;
  assign lk_alloc = al_valid;

  // I3 REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      al_valid         <= 1'b0;
      bo_valid         <= 1'b0;
      dq_commit_new    <= 1'b0;
      dq_commit_replay <= 1'b0;
    end else begin
      al_valid         <= admit && line_op;
      bo_valid         <= admit && i2_bar_reg;
      dq_commit_new    <= admit;
      dq_commit_replay <= replay;
    end
  end

  always @(posedge clk) begin
    if (seq_op) begin
      dq_commit_rid  <= i2_rid_reg;
      dq_commit_seq  <= i2_seq_reg;
      dq_commit_pool <= dd_pool_idx;
    end
  end

  always @(posedge clk) begin
    if (admit) begin
      al_rid  <= i2_rid_reg;
      al_seq  <= i2_seq_reg;
      al_opc  <= i2_opc_reg;
      al_size <= i2_size_reg;
      al_addr <= i2_addr_reg;
      al_opnd <= i2_opnd_reg;
      al_pool <= dd_pool_idx;
      bo_rid  <= i2_rid_reg;
      bo_seq  <= i2_seq_reg;
      bo_opc  <= i2_opc_reg;
      bo_opnd <= i2_opnd_reg[BAR_OPND_W-1:0];
      bo_pool <= dd_pool_idx;
    end
  end

  // IMMEDIATE QUEUE
  wire [IMM_W-1:0] imm_head;
  wire imm_full;
  wire imm_empty;
  wire [IMM_CNT_W-1:0] imm_count;
  wire [RFA_STATUS_W-1:0] imm_status = send_prot_err ? RFA_ST_PROT_ERR : RFA_ST_RETRY;

  rfa_fifo #(
      .DEPTH(RFA_IMM_DEPTH),
      .WIDTH(IMM_W)
  ) u_imm_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (imm_push),
      .push_data({i2_rid_reg, i2_seq_reg, imm_status}),
      .pop      (ig_imm_valid && rs_imm_ready),
      .head     (imm_head),
      .full     (imm_full),
      .empty    (imm_empty),
      .count    (imm_count)
  );

  assign ig_imm_valid  = !imm_empty;
  assign ig_imm_rid    = imm_head[IMM_W-1-:RFA_RID_W];
  assign ig_imm_seq    = imm_head[RFA_STATUS_W+:RFA_SEQ_W];
  assign ig_imm_status = imm_head[RFA_STATUS_W-1:0];

  // LAUNCH RULE
  // Every flit in I1 or I2 other than an ACK may still need an immediate response. A replay
  // can come from the commit in I3, a REPLAY in I2 or any flit in I1. Pops of the cycle are
  // not counted, so room that frees is seen a cycle late.
  wire i1_seq_op = head_valid_reg && !is_ack;
  wire [IMM_CNT_W:0] imm_need = {1'b0, imm_count} + {{IMM_CNT_W{1'b0}}, i1_seq_op}
                              + {{IMM_CNT_W{1'b0}}, seq_op} + {{IMM_CNT_W{1'b0}}, 1'b1};
  wire [RPL_FREE_W:0] rpl_need = {{RPL_FREE_W{1'b0}}, dq_commit_replay}
                               + {{RPL_FREE_W{1'b0}}, replay}
                               + {{RPL_FREE_W{1'b0}}, i1_seq_op} + {{RPL_FREE_W{1'b0}}, 1'b1};

  assign launch_ok = (imm_need <= IMM_ROOM) && (rpl_need <= {1'b0, dd_rpl_free});

  // ERROR PULSES
  always @(posedge clk) begin
    if (!rst_n) begin
      ig_par_err  <= 1'b0;
      ig_prot_err <= 1'b0;
      ig_ack_err  <= 1'b0;
    end else begin
      ig_par_err  <= in_par_drop;
      ig_prot_err <= send_prot_err;
      ig_ack_err  <= i2_valid_reg && dd_ack_err;
    end
  end

  // The input buffer holds one flit beyond the credits and the immediate queue is reserved
  // ahead, so their full flags only feed assertions.
  // A parity error drops the whole flit, whichever slice it is in.
  wire unused_ok = &{1'b0, fifo_full, fifo_count, imm_full, in_slice_err};

endmodule
