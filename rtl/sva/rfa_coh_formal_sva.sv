// Simulation twin of the rfa_coh proof: a held snoop is answered within its bound.
`include "rfa_widths.vh"
module rfa_coh_formal_sva #(
    parameter integer NUM_SNP_SLOT = 4,
    parameter integer SLOT_W       = 2,
    parameter integer STATE_W      = 3,  // snoop slot state of rfa_coh_snp
    parameter integer CREDIT_W     = 3,
    parameter integer HOLD_WAIT    = 3,
    parameter integer READY_WAIT   = 2,
    parameter integer DATA_WAIT    = 3,
    parameter integer CREDIT_WAIT  = 3,
    parameter integer ANSWER_BOUND = 54
) (
    input wire                                            clk,
    input wire                                            rst_n,
    input wire [                NUM_SNP_SLOT*STATE_W-1:0] state_flat,
    input wire [                        NUM_SNP_SLOT-1:0] hold_sent_flat,
    input wire [NUM_SNP_SLOT*(`RFA_SET_W+`RFA_WAY_W)-1:0] snp_hold_set_way,
    input wire [                        NUM_SNP_SLOT-1:0] snp_fill_wait,
    input wire [                        NUM_SNP_SLOT-1:0] snp_rdo_ack,
    input wire                                            tr_hold_done_valid,
    input wire [                          `RFA_SET_W-1:0] tr_hold_done_set,
    input wire [                          `RFA_WAY_W-1:0] tr_hold_done_way,
    input wire                                            co_rdo_valid,
    input wire                                            ca_rdo_ready,
    input wire [                             `RFA_MB_W:0] co_rdo_dest,
    input wire                                            ca_rdo_data_valid,
    input wire [                             `RFA_MB_W:0] ca_rdo_dest,
    input wire [                            CREDIT_W-1:0] credit_count,
    input wire                                            m_snprsp_credit,
    input wire                                            ca_mb_alloc,
    input wire [                          `RFA_SET_W-1:0] ca_mb_set,
    input wire [                          `RFA_WAY_W-1:0] ca_mb_way
);

  localparam integer SET_WAY_W = `RFA_SET_W + `RFA_WAY_W;
  localparam [STATE_W-1:0] SS_FREE = 0;
  localparam [STATE_W-1:0] SS_LOOK = 2;
  localparam [STATE_W-1:0] SS_HOLD = 5;
  localparam [STATE_W-1:0] SS_RDO = 6;
  localparam [STATE_W-1:0] SS_ANSWER = 7;

  // SHARED NEIGHBOUR WAITS
  int ready_wait;
  int credit_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_wait  <= 0;
      credit_wait <= 0;
    end else begin
      ready_wait  <= (co_rdo_valid && !ca_rdo_ready) ? ready_wait + 1 : 0;
      credit_wait <= ((credit_count == '0) && !m_snprsp_credit) ? credit_wait + 1 : 0;
    end
  end

  wire late_ready = co_rdo_valid && !ca_rdo_ready && (ready_wait >= READY_WAIT - 1);
  wire late_credit = (credit_wait >= CREDIT_WAIT - 1) && !m_snprsp_credit;

  // SNOOP READ-OUT DESTINATION
  a_rdo_snoop_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ca_rdo_data_valid && ca_rdo_dest[`RFA_MB_W]) |-> (ca_rdo_dest[`RFA_MB_W-1:SLOT_W] == '0));

  // HOLD AGES
  // A cycle in which a neighbour is later than the latency that the proof allows it is
  // charged to the neighbour, and so is the wait of a read-out for a miss buffer that still
  // fills the way. The age counts only the cycles that rfa_coh itself spends.
  genvar s;
  generate
    for (s = 0; s < NUM_SNP_SLOT; s = s + 1) begin : g_hold
      wire [STATE_W-1:0] state = state_flat[STATE_W*s+:STATE_W];
      wire [SET_WAY_W-1:0] set_way = snp_hold_set_way[SET_WAY_W*s+:SET_WAY_W];
      wire [`RFA_MB_W:0] dest = {1'b1, {(`RFA_MB_W - SLOT_W) {1'b0}}, s[SLOT_W-1:0]};
      wire done_here = tr_hold_done_valid && ({tr_hold_done_set, tr_hold_done_way} == set_way);
      wire data_here = ca_rdo_data_valid && (ca_rdo_dest == dest);
      reg [STATE_W-1:0] prev_state_reg;
      reg followed_reg;
      reg data_due_reg;
      reg rdo_acked_reg;
      reg line_back_reg;
      int age;
      int done_wait;
      int data_wait;

      wire late_done = (state == SS_HOLD) && hold_sent_flat[s] && (done_wait >= HOLD_WAIT - 1)
          && !done_here;
      wire late_data = data_due_reg && (data_wait >= DATA_WAIT - 1) && !data_here;
      wire late_fill = (state == SS_RDO) && !rdo_acked_reg && snp_fill_wait[s];
      wire excused = late_done || late_data || late_fill || late_ready || late_credit;

      always @(posedge clk) begin
        if (!rst_n) begin
          prev_state_reg <= SS_FREE;
          followed_reg   <= 1'b0;
          data_due_reg   <= 1'b0;
          rdo_acked_reg  <= 1'b0;
          line_back_reg  <= 1'b0;
          age            <= 0;
          done_wait      <= 0;
          data_wait      <= 0;
        end else begin
          prev_state_reg <= state;
          line_back_reg <= data_here && data_due_reg;
          done_wait <= ((state == SS_HOLD) && hold_sent_flat[s]) ? done_wait + 1 : 0;
          if (co_rdo_valid && ca_rdo_ready && (co_rdo_dest == dest)) begin
            data_due_reg <= 1'b1;
            data_wait    <= 0;
          end else if (data_here) begin
            data_due_reg <= 1'b0;
          end else if (data_due_reg) begin
            data_wait <= data_wait + 1;
          end

          rdo_acked_reg <= (state == SS_RDO) && (rdo_acked_reg || snp_rdo_ack[s]);

          if ((prev_state_reg == SS_LOOK) && (state == SS_HOLD)) begin
            followed_reg <= 1'b1;
            age          <= excused ? 0 : 1;
          end else if (state == SS_FREE) begin
            followed_reg <= 1'b0;
          end else if (followed_reg && !excused) begin
            age <= age + 1;
          end
        end
      end

      // ASSUMPTIONS OF THE PROOF
      a_rdo_data_due :
      assert property (@(posedge clk) disable iff (!rst_n) data_here |-> data_due_reg);

      a_no_fill_while_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          ((state == SS_HOLD) || ((state == SS_RDO) && !data_due_reg))
          |-> !(ca_mb_alloc && ({ca_mb_set, ca_mb_way} == set_way)));

      // PROPERTIES
      a_hold_answered :
      assert property (@(posedge clk) disable iff (!rst_n) followed_reg |-> age <= ANSWER_BOUND);

      a_line_after_readout :
      assert property (@(posedge clk) disable iff (!rst_n)
          ((prev_state_reg == SS_RDO) && (state == SS_ANSWER)) |-> line_back_reg);

      c_hold_judged :
      cover property (@(posedge clk) disable iff (!rst_n) followed_reg && (state == SS_FREE));
    end
  endgenerate

endmodule

bind rfa_coh rfa_coh_formal_sva #(
    .NUM_SNP_SLOT(NUM_SNP_SLOT),
    .SLOT_W      (SNP_SLOT_W),
    .CREDIT_W    ($clog2(SNPRSP_CREDITS + 1))
) u_rfa_coh_formal_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .state_flat        (u_snp.state_flat),
    .hold_sent_flat    (u_snp.hold_sent_flat),
    .snp_hold_set_way  (snp_hold_set_way),
    .snp_fill_wait     (snp_fill_wait),
    .snp_rdo_ack       (snp_rdo_ack),
    .tr_hold_done_valid(tr_hold_done_valid),
    .tr_hold_done_set  (tr_hold_done_set),
    .tr_hold_done_way  (tr_hold_done_way),
    .co_rdo_valid      (co_rdo_valid),
    .ca_rdo_ready      (ca_rdo_ready),
    .co_rdo_dest       (co_rdo_dest),
    .ca_rdo_data_valid (ca_rdo_data_valid),
    .ca_rdo_dest       (ca_rdo_dest),
    .credit_count      (u_snp.u_snprsp_tx.credit_count),
    .m_snprsp_credit   (m_snprsp_credit),
    .ca_mb_alloc       (ca_mb_alloc),
    .ca_mb_set         (ca_mb_set),
    .ca_mb_way         (ca_mb_way)
);
