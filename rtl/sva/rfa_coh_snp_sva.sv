// Assertions for rfa_coh_snp.
module rfa_coh_snp_sva #(
    parameter integer NUM_SLOT = 4,
    parameter integer SLOT_W   = 2
) (
    input wire                clk,
    input wire                rst_n,
    input wire                s_snp_valid,
    input wire [NUM_SLOT-1:0] slot_free,
    input wire                send_commit,
    input wire                credit_ok,
    input wire                send_active_reg,
    input wire [NUM_SLOT-1:0] slot_answer,
    input wire [  SLOT_W-1:0] send_slot_reg,
    input wire                co_snp_valid,
    input wire [NUM_SLOT-1:0] slot_look,
    input wire                match_valid_reg,
    input wire [  SLOT_W-1:0] match_slot_reg,
    input wire [  SLOT_W-1:0] look_slot_reg,
    input wire                m_snprsp_valid,
    input wire [         1:0] m_snprsp_flags    // {beat, data flag}
);

  // SNOOP CREDITS
  a_slot_for_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) s_snp_valid |-> (slot_free != '0));

  // PENDING RESULT
  // The result of a snoop arrives one cycle after it was presented, while the next snoop
  // may be presented, so each belongs to its own slot.
  a_snoop_result_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_valid_reg |-> slot_look[match_slot_reg]);

  a_snoop_look_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_snp_valid |-> slot_look[look_slot_reg] && !(match_valid_reg && (match_slot_reg == look_slot_reg)));

  a_result_follows_look :
  assert property (@(posedge clk) disable iff (!rst_n) co_snp_valid |=> match_valid_reg);

  // RESPONSE SENDER
  a_send_credit :
  assert property (@(posedge clk) disable iff (!rst_n) send_commit |-> credit_ok);

  a_active_slot_answers :
  assert property (@(posedge clk) disable iff (!rst_n) send_active_reg |-> slot_answer[send_slot_reg]);

  // Beat 1 is the next flit on the channel after beat 0.
  a_beat0_keeps_sender :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_snprsp_valid && m_snprsp_flags[0] && !m_snprsp_flags[1]) |-> send_active_reg);

  a_beat1_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      (send_active_reg && send_commit) |=> m_snprsp_valid && m_snprsp_flags[0] && m_snprsp_flags[1]);

  // CORNERS
  c_all_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n) slot_free == '0);

  c_data_answer :
  cover property (@(posedge clk) disable iff (!rst_n) m_snprsp_valid && m_snprsp_flags[1]);

endmodule

bind rfa_coh_snp rfa_coh_snp_sva #(
    .NUM_SLOT(NUM_SLOT),
    .SLOT_W  (SLOT_W)
) u_rfa_coh_snp_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_snp_valid    (s_snp_valid),
    .slot_free      (slot_free),
    .send_commit    (send_commit),
    .credit_ok      (credit_ok),
    .send_active_reg(send_active_reg),
    .slot_answer    (slot_answer),
    .send_slot_reg  (send_slot_reg),
    .co_snp_valid   (co_snp_valid),
    .slot_look      (slot_look),
    .match_valid_reg(match_valid_reg),
    .match_slot_reg (match_slot_reg),
    .look_slot_reg  (look_slot_reg),
    .m_snprsp_valid (m_snprsp_valid),
    .m_snprsp_flags ({m_snprsp_flit[RFA_SNPRSP_BEAT_LSB], m_snprsp_flit[RFA_SNPRSP_DATA_FLAG_LSB]})
);
