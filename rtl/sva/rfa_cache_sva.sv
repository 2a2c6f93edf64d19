// Assertions for rfa_cache.
`include "rfa_widths.vh"

module rfa_cache_sva (
    input wire                                             clk,
    input wire                                             rst_n,
    input wire [                        `RFA_NUM_BANK-1:0] ca_rd_ok,
    input wire [                        `RFA_NUM_BANK-1:0] ca_wr_ok_int,
    input wire [                        `RFA_NUM_BANK-1:0] ca_wr_ok_fp,
    input wire                                             ca_cmp_ok_int,
    input wire                                             ca_cmp_ok_fp,
    input wire                                             is_valid,
    input wire [                           `RFA_SET_W-1:0] is_set,
    input wire [                           `RFA_WAY_W-1:0] is_way,
    input wire [                          `RFA_BANK_W-1:0] is_bank,
    input wire [                                      1:0] is_skip_read,
    input wire [                           `RFA_OPC_W-1:0] is_opc,
    input wire [                          `RFA_BANK_W-1:0] is_offset_bank,
    input wire                                             op_valid,
    input wire                                             a5_valid_reg,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] a5_index_reg,
    input wire [                          `RFA_BANK_W-1:0] a5_bank_reg,
    input wire                                             a5_two_reg,
    input wire                                             a6_valid_reg,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] a6_index_reg,
    input wire [                          `RFA_BANK_W-1:0] a6_bank_reg,
    input wire                                             a6_two_reg,
    input wire                                             a7_valid_reg,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] a7_index_reg,
    input wire [                          `RFA_BANK_W-1:0] a7_bank_reg,
    input wire                                             a7_two_reg,
    input wire [                                      9:8] late_valid_reg,
    input wire [                                    12:11] fadd_valid_reg,
    input wire [                                      9:8] late_two_reg,
    input wire [                        `RFA_NUM_BANK-1:0] bank_en,
    input wire [                        `RFA_NUM_BANK-1:0] bank_we,
    input wire [                        `RFA_NUM_BANK-1:0] atomic_rd5,
    input wire [                        `RFA_NUM_BANK-1:0] pseudo_rd5,
    input wire [                                      1:0] q5_kind_reg,
    input wire                                             q5_beat_reg,
    input wire [                                      1:0] q8_kind_reg,
    input wire [                        `RFA_NUM_BANK-1:0] q8_wmask_reg,
    input wire [                                      1:0] sel_kind,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] scrub_ptr,
    input wire [                                      1:0] xr_need,
    input wire                                             xr_valid,
    input wire                                             xc_valid,
    input wire [2*(`RFA_SET_W+`RFA_WAY_W+`RFA_BANK_W)-1:0] xr_gran,
    input wire [                                      1:0] xr_wr_en,
    input wire [                        `RFA_STATUS_W-1:0] xr_status,
    input wire [                             `RFA_TRK_W:0] inflight,
    input wire [          3*`RFA_NUM_SET*`RFA_NUM_WAY-1:0] way_state,
    input wire                                             ca_fill_ready,
    input wire [                           `RFA_SET_W-1:0] co_fill_set,
    input wire [                           `RFA_WAY_W-1:0] co_fill_way,
    input wire                                             ca_rdo_ready,
    input wire                                             ca_rdo_data_valid,
    input wire                                             ca_miss_ack,
    input wire                                             ca_yld_valid,
    input wire                                             co_yld_ready,
    input wire [                           `RFA_SET_W-1:0] ca_yld_set,
    input wire [                           `RFA_WAY_W-1:0] ca_yld_way,
    input wire [                                      1:0] ca_hold_valid,
    input wire [                         2*`RFA_SET_W-1:0] ca_hold_set,
    input wire [                         2*`RFA_WAY_W-1:0] ca_hold_way,
    input wire                                             co_fill_valid,
    input wire                                             co_rdo_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                     10*`RFA_NUM_BANK-1:0] busy_now,
    input wire [                     10*`RFA_NUM_BANK-1:0] kept,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                                      9:0] cmp_now,
    input wire                                             hold_due,
    input wire [                                     17:0] hold_cmp_reg,
    input wire [                             `RFA_TRK_W:0] rs_cq_free,
    input wire                                             cq_room,
    input wire                                             tr_claim_valid,
    input wire [                                      1:0] blocked_reg,
    input wire                                             hold_room,
    input wire                                             tr_chain_end_valid,
    input wire [                           `RFA_SET_W-1:0] tr_chain_end_set,
    input wire [                           `RFA_WAY_W-1:0] tr_chain_end_way,
    input wire                                             lk_pin,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] lk_pin_index,
    input wire                                             victim_take,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] victim_index,
    input wire                                             write_valid,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] write_index,
    input wire                                             write1_valid,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] write1_index,
    input wire                                             write_dirty,
    input wire                                             rdo_read_valid,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] rdo_read_index,
    input wire [                                      1:0] rdo_read_kind,
    input wire                                             ca_rdo_dirty,
    input wire                                             scrub_first,
    input wire                                             scrub_go,
    input wire                                             i2_valid,
    input wire                                             i2_hit,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] i2_index,
    input wire                                             i3_alloc,
    input wire [                                      2:0] ca_lk_state,
    input wire [          3*`RFA_NUM_SET*`RFA_NUM_WAY-1:0] state_reg,
    input wire [            `RFA_NUM_SET*`RFA_NUM_WAY-1:0] snp_wait_reg,
    input wire                                             i3_valid,
    input wire                                             lk_alloc,
    input wire                                             ca_lk_hit,
    input wire [                           `RFA_SET_W-1:0] ca_lk_set,
    input wire [                           `RFA_WAY_W-1:0] ca_lk_way,
    input wire [            `RFA_NUM_SET*`RFA_NUM_WAY-1:0] er_quarantine,
    input wire                                             tr_miss_valid,
    input wire [                           `RFA_SET_W-1:0] tr_miss_set,
    input wire                                             tr_press_valid,
    input wire [                           `RFA_SET_W-1:0] tr_press_set,
    input wire                                             keep_load_press,
    input wire                                             keep_load_evict,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] keep_press_index,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] keep_scan_index,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] keep_open_index,
    input wire                                             keep_next,
    input wire                                             keep_yield_open,
    input wire                                             pick_miss_ok,
    input wire [                         `RFA_NUM_WAY-1:0] pick_own,
    input wire [                           `RFA_SET_W-1:0] pick_set,
    input wire [                           `RFA_WAY_W-1:0] pick_cand_way,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] pick_cand_index,
    input wire [                     `RFA_TAG_UPD_NUM-1:0] pick_cand_hits,
    input wire [                         `RFA_NUM_SET-1:0] pick_set_usable,
    input wire [                         `RFA_NUM_WAY-1:0] pick_marked,
    input wire [                         `RFA_NUM_WAY-1:0] pick_snooped,
    input wire                                             pick_qrt_valid,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] pick_qrt_index,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] pick_qscan_index,
    input wire                                             pick_snp_taken,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] pick_snp_index,
    input wire                                             pick_i3_pin,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] pick_i3_index,
    input wire                                             pick_scrub_set,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] pick_scrub_index,
    input wire                                             pick_rdo_valid,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] pick_rdo_index,
    input wire                                             pick_yield_fire,
    input wire [                `RFA_SET_W+`RFA_WAY_W-1:0] pick_yield_index,
    input wire [              `RFA_NUM_SET*`RFA_WAY_W-1:0] pick_cand_way_reg,
    input wire                                             chain_end_stale,
    input wire [                                      1:0] scrub_next_kind,
    input wire                                             scrub_set_missing,
    input wire                                             scrub_pick_clash
);

  `include "rfa_defs.vh"

  // SIZES
  localparam integer INDEX_W = RFA_SET_W + RFA_WAY_W;
  localparam integer GRAN_ID_W = INDEX_W + RFA_BANK_W;  // {set, way, bank}
  localparam integer GRAN1_LSB = GRAN_ID_W;
  localparam integer HOLD_YIELD = 1;

  localparam [2:0] WS_PEND = 3'd1;
  localparam [2:0] WS_VALID = 3'd2;
  localparam [2:0] WS_HELD = 3'd3;
  localparam [1:0] PS_FILL = 2'd1;
  localparam [1:0] PS_SCRUB = 2'd3;

  // ACCESSES PER BANK
  logic [7:0] fill_wr;
  logic [7:0] scrub_wr;
  logic [7:0] xr_wr;
  logic [3:0] sources    [8];
  logic       port_clash;
  always_comb begin
    fill_wr = (q5_kind_reg == PS_FILL) ? (q5_beat_reg ? 8'hF0 : 8'h0F) : 8'h00;
    scrub_wr = (q8_kind_reg == PS_SCRUB) ? q8_wmask_reg : 8'h00;
    xr_wr = (xr_need[0] ? (8'd1 << xr_gran[0+:RFA_BANK_W]) : 8'd0)
            | (xr_need[1] ? (8'd1 << xr_gran[GRAN1_LSB+:RFA_BANK_W]) : 8'd0);
    port_clash = 1'b0;
    for (int b = 0; b < 8; b++) begin
      sources[b] = 4'(atomic_rd5[b]) + 4'(pseudo_rd5[b]) + 4'(fill_wr[b]) + 4'(scrub_wr[b])
                   + 4'(xr_wr[b]);
      port_clash = port_clash || (sources[b] > 4'd1);
    end
  end

  a_bank_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) !port_clash);

  a_two_granule_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (xr_need == 2'b11) |-> (xr_gran[0+:RFA_BANK_W] != xr_gran[GRAN1_LSB+:RFA_BANK_W]));

  a_we_needs_en :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_we & ~bank_en) == 8'd0);

  // READ SKIP AGREES WITH WHAT IS IN FLIGHT
  // An older same-granule atomic picked one to five cycles before sits in S5 to S9.
  function automatic logic older_on_granule(input logic [GRAN_ID_W-1:0] gran, input logic v,
                                            input logic [INDEX_W-1:0] index,
                                            input logic [RFA_BANK_W-1:0] bank, input logic two);
    return v && (({index, bank} == gran) || (two && ({index, bank + 3'd1} == gran)));
  endfunction

  // Index of S8 to S12 and bank of S8 and S9, kept here from S7
  logic [   INDEX_W-1:0] late_index[8:12];
  logic [RFA_BANK_W-1:0] late_bank [ 8:9];
  always_ff @(posedge clk) begin
    late_index[8] <= a7_index_reg;
    late_bank[8]  <= a7_bank_reg;
    late_bank[9]  <= late_bank[8];
    for (int stage = 9; stage <= 12; stage++) begin
      late_index[stage] <= late_index[stage-1];
    end
  end

  logic [GRAN_ID_W-1:0] is_gran0;
  logic [GRAN_ID_W-1:0] is_gran1;
  logic [1:0] in_flight;
  always_comb begin
    is_gran0 = {is_set, is_way, is_bank};
    is_gran1 = {is_set, is_way, is_bank + 3'd1};
    in_flight[0] = older_on_granule(is_gran0, a5_valid_reg, a5_index_reg, a5_bank_reg, a5_two_reg)
        || older_on_granule(is_gran0, a6_valid_reg, a6_index_reg, a6_bank_reg, a6_two_reg) ||
        older_on_granule(is_gran0, a7_valid_reg, a7_index_reg, a7_bank_reg, a7_two_reg) ||
        older_on_granule(is_gran0, late_valid_reg[8], late_index[8], late_bank[8],
                         late_two_reg[8]) ||
        older_on_granule(is_gran0, late_valid_reg[9], late_index[9], late_bank[9], late_two_reg[9]);
    in_flight[1] = older_on_granule(is_gran1, a5_valid_reg, a5_index_reg, a5_bank_reg, a5_two_reg)
        || older_on_granule(is_gran1, a6_valid_reg, a6_index_reg, a6_bank_reg, a6_two_reg) ||
        older_on_granule(is_gran1, a7_valid_reg, a7_index_reg, a7_bank_reg, a7_two_reg) ||
        older_on_granule(is_gran1, late_valid_reg[8], late_index[8], late_bank[8],
                         late_two_reg[8]) ||
        older_on_granule(is_gran1, late_valid_reg[9], late_index[9], late_bank[9], late_two_reg[9]);
  end

  a_skip_read_granule0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_valid |-> (is_skip_read[0] == in_flight[0]));

  a_skip_read_granule1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_valid && (is_opc == RFA_OP_CAS128) |-> (is_skip_read[1] == in_flight[1]));

  a_skip_read_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_valid && (is_opc != RFA_OP_CAS128) |-> !is_skip_read[1]);

  a_bank_matches_offset :
  assert property (@(posedge clk) disable iff (!rst_n) is_valid |-> (is_offset_bank == is_bank));

  a_cas128_even_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_valid && (is_opc == RFA_OP_CAS128) |-> !is_bank[0]);

  // ISSUE WITHIN THE EXPORTED LIMITS
  logic is_fp;
  logic [RFA_NUM_BANK-1:0] rd_ok_q;
  logic [RFA_NUM_BANK-1:0] wr_ok_int_q;
  logic [RFA_NUM_BANK-1:0] wr_ok_fp_q;
  logic cmp_ok_int_q;
  logic cmp_ok_fp_q;
  assign is_fp = (is_opc == RFA_OP_FADD);
  always_ff @(posedge clk) begin
    rd_ok_q <= ca_rd_ok;
    wr_ok_int_q <= ca_wr_ok_int;
    wr_ok_fp_q <= ca_wr_ok_fp;
    cmp_ok_int_q <= ca_cmp_ok_int;
    cmp_ok_fp_q <= ca_cmp_ok_fp;
  end

  a_issue_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_valid && !is_skip_read[0] |-> rd_ok_q[is_bank]);

  a_issue_write_slot_int :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_valid && !is_fp |-> wr_ok_int_q[is_bank] && cmp_ok_int_q);

  a_issue_write_slot_fp :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_valid && is_fp |-> wr_ok_fp_q[is_bank] && cmp_ok_fp_q);

  // A scrub taken in the cycle after an integer pick would rewrite in its write slot
  a_scrub_take_not_on_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sel_kind == PS_SCRUB) |-> !(is_valid && !is_fp));

  // REGISTERED LIMITS
  // The limits are registered a cycle ahead. They must equal the limits worked out from the
  // slots as they stand in the pick's own cycle, and the completion-queue room may only be
  // stricter.
  localparam integer NUM_BANK = RFA_NUM_BANK;
  localparam integer K_RD = 2;
  localparam integer K_WR_INT = 7;
  localparam integer K_WR_FP = 9;

  logic [NUM_BANK-1:0] rd_ok_now;
  logic [NUM_BANK-1:0] wr_ok_int_now;
  logic [NUM_BANK-1:0] wr_ok_fp_now;
  logic cmp_slot_int_now;
  logic cmp_slot_fp_now;
  logic cq_room_now;
  assign rd_ok_now = ~(busy_now[K_RD*NUM_BANK+:NUM_BANK] | kept[K_RD*NUM_BANK+:NUM_BANK]);
  assign wr_ok_int_now = ~(busy_now[K_WR_INT*NUM_BANK+:NUM_BANK]
      | kept[K_WR_INT*NUM_BANK+:NUM_BANK]);
  assign wr_ok_fp_now = ~(busy_now[K_WR_FP*NUM_BANK+:NUM_BANK] | kept[K_WR_FP*NUM_BANK+:NUM_BANK]);
  assign cmp_slot_int_now = !cmp_now[K_WR_INT] && !(!hold_due && hold_cmp_reg[K_WR_INT]);
  assign cmp_slot_fp_now = !cmp_now[K_WR_FP] && !(!hold_due && hold_cmp_reg[K_WR_FP]);
  assign cq_room_now = {1'b0, rs_cq_free} > ({1'b0, inflight} + {7'd0, is_valid});

  a_limits_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ca_rd_ok == rd_ok_now) && (ca_wr_ok_int == wr_ok_int_now) && (ca_wr_ok_fp == wr_ok_fp_now));

  a_cmp_limit_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ca_cmp_ok_int || (cmp_slot_int_now && cq_room_now))
      && (!ca_cmp_ok_fp || (cmp_slot_fp_now && cq_room_now)));

  a_cq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({1'b0, inflight} + {7'd0, is_valid}) <= {1'b0, rs_cq_free});

  // ENTRY KEPT FOR A HOLD
  // From the cycle after a hold is made to its held pick, the picks leave one entry free,
  // and the held pick is given it.
  a_hold_keeps_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (hold_cmp_reg != 18'd0) |-> cq_room_now);

  a_held_pick_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) hold_due |-> cq_room);

  a_operands_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid == a7_valid_reg);

  a_completion_was_issued :
  assert property (@(posedge clk) disable iff (!rst_n) xc_valid |-> (inflight != 7'd0));

  // UNIQUE HELD
  // An atomic reads and writes only a way that holds its line Unique. The read is checked
  // in S5, its read stage, because the unit testbench issues one cycle after the last fill
  // beat, ahead of the FILL_DONE event that the tracker waits for.
  a_read_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      a5_valid_reg |-> (way_state[a5_index_reg*3+:3] == WS_VALID)
      || (way_state[a5_index_reg*3+:3] == WS_HELD));

  a_write_unique_granule0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      xr_valid && xr_wr_en[0] |->
      (way_state[xr_gran[RFA_BANK_W+:INDEX_W]*3+:3] == WS_VALID)
      || (way_state[xr_gran[RFA_BANK_W+:INDEX_W]*3+:3] == WS_HELD));

  a_write_unique_granule1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      xr_valid && xr_wr_en[1] |->
      (way_state[xr_gran[GRAN1_LSB+RFA_BANK_W+:INDEX_W]*3+:3] == WS_VALID)
      || (way_state[xr_gran[GRAN1_LSB+RFA_BANK_W+:INDEX_W]*3+:3] == WS_HELD));

  a_ok_write_needs_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      xr_valid && (xr_status == RFA_ST_CMP_FAIL) |-> (xr_wr_en == 2'd0));

  // FILLS, READ-OUTS, SCRUB
  a_fill_into_pend :
  assert property (@(posedge clk) disable iff (!rst_n)
      ca_fill_ready |-> (way_state[{co_fill_set, co_fill_way}*3+:3] == WS_PEND));

  a_fill_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ca_fill_ready |-> co_fill_valid);

  a_rdo_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ca_rdo_ready |-> co_rdo_valid);

  a_rdo_data_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ca_rdo_ready |-> ##6 ca_rdo_data_valid);

  a_scrub_valid_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sel_kind == PS_SCRUB) |-> (way_state[scrub_ptr*3+:3] == WS_VALID));

  // A waiting yield may be withdrawn when its way leaves VALID, never moved to another way.
  a_yield_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ca_yld_valid && !co_yld_ready ##1 ca_yld_valid |-> $stable(
      {ca_yld_set, ca_yld_way}
  ));

  a_yield_on_valid_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      ca_yld_valid |-> (way_state[{ca_yld_set, ca_yld_way}*3+:3] == WS_VALID));

  a_snoop_arm_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      ca_hold_valid[0] |->
      (way_state[{ca_hold_set[0+:RFA_SET_W], ca_hold_way[0+:RFA_WAY_W]}*3+:3] == WS_HELD)
      || (way_state[{ca_hold_set[0+:RFA_SET_W], ca_hold_way[0+:RFA_WAY_W]}*3+:3] == WS_PEND));

  a_hold_arm_way_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ca_hold_valid[HOLD_YIELD] |-> (way_state[{ca_hold_set[HOLD_YIELD*RFA_SET_W+:RFA_SET_W],
      ca_hold_way[HOLD_YIELD*RFA_WAY_W+:RFA_WAY_W]}*3+:3] == WS_HELD));

  // TAG-STAGE MEETINGS THAT THE OTHER UNITS RULE OUT
  // A chain end is picked only when no request joins the chain, so it never lands on the
  // pin of an allocated request in I3.
  // An FADD is answered from S10 and writes in S12. Its entry is freed after the capture and
  // the chain end follows the free through two tracker registers, so the end of its chain
  // reaches the cache only after the write.
  a_chain_end_after_fadd_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_chain_end_valid |->
          !(fadd_valid_reg[11] && (late_index[11] == {tr_chain_end_set, tr_chain_end_way}))
          && !(fadd_valid_reg[12] && (late_index[12] == {tr_chain_end_set, tr_chain_end_way})));

  a_chain_end_not_on_new_pin :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_chain_end_valid && lk_pin |-> ({tr_chain_end_set, tr_chain_end_way} != lk_pin_index));

  // A chain ends after its last entry is freed, so a written way is still pinned.
  a_write_not_on_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      victim_take |-> !(write_valid && (write_index == victim_index))
      && !(write1_valid && (write1_index == victim_index)));

  // DIRTY FLAG OF A READ-OUT
  // A line that an atomic wrote with status OK since its way was filled is read out dirty.
  // The flag is taken in S5 of the read-out and leaves with the line three cycles later.
  localparam integer NUM_WAYS_ALL = RFA_NUM_SET * RFA_NUM_WAY;
  localparam [1:0] RK_VICTIM = 2'd0;

  logic [NUM_WAYS_ALL-1:0] written_reg;  // written since the last fill of the way
  logic [NUM_WAYS_ALL-1:0] victim_written_reg;  // the line that a victim pick took out
  logic [NUM_WAYS_ALL-1:0] written_now;

  always_comb begin
    written_now = written_reg;
    if (write_valid && write_dirty) written_now[write_index] = 1'b1;
    if (write1_valid && write_dirty) written_now[write1_index] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= '0;
      victim_written_reg <= '0;
    end else begin
      written_reg <= written_now;
      if (rdo_read_valid && (rdo_read_kind != RK_VICTIM)) written_reg[rdo_read_index] <= 1'b0;
      if (victim_take) begin
        victim_written_reg[victim_index] <= written_now[victim_index];
        written_reg[victim_index] <= 1'b0;
      end
    end
  end

  wire read_dirty_due = rdo_read_valid && ((rdo_read_kind == RK_VICTIM)
      ? victim_written_reg[rdo_read_index] : written_reg[rdo_read_index]);

  a_rdo_dirty_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) ca_rdo_data_valid && $past(
      read_dirty_due, 3
  ) |-> ca_rdo_dirty);

  // COVERAGE
  c_fill :
  cover property (@(posedge clk) ca_fill_ready);
  c_rdo :
  cover property (@(posedge clk) ca_rdo_data_valid);
  c_miss :
  cover property (@(posedge clk) ca_miss_ack);
  c_skip :
  cover property (@(posedge clk) is_valid && is_skip_read[0]);
  c_yield_taken :
  cover property (@(posedge clk) ca_yld_valid && co_yld_ready);
  c_fill_blocked :
  cover property (@(posedge clk) co_fill_valid && !ca_fill_ready);
  c_hold_waits_for_room :
  cover property (@(posedge clk) disable iff (!rst_n)
      tr_claim_valid && (blocked_reg == 2'd3) && (hold_due || (hold_cmp_reg == 18'd0))
      && !hold_room);
  c_held_pick_after_refused_pick :
  cover property (@(posedge clk) disable iff (!rst_n) !cq_room ##1 (hold_due && cq_room));

  // RESERVED SCRUB
  // A scrub in the cycle it reserved finds both slots free and no integer pick beside it
  a_scrub_reserved_chosen :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_first |-> scrub_go);

  a_scrub_reserved_not_on_pick :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_first |=> !(is_valid && !is_fp));

  c_scrub_reserved :
  cover property (@(posedge clk) scrub_first);

  // YIELD KEEP FLAG BEFORE THE PICK
  // The keep flag is loaded from the next state without the victim pick of its cycle, so
  // the pick must never take the way whose flag is loaded as kept for a yield that is open
  // or opens. With no yield open the flag is not read.
  wire [`RFA_SET_W+`RFA_WAY_W-1:0] keep_index =
      keep_load_press ? keep_press_index : (keep_load_evict ? keep_scan_index : keep_open_index);

  a_keep_not_on_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(victim_take && (victim_index == keep_index) && keep_next
        && (keep_load_press || keep_load_evict || keep_yield_open)));

  // HAZARDS OF THE REGISTERED PIPELINES
  // Snoop or yield read-out reading the way that the I2 record of a request hit, and the
  // pin of that request withheld in I3
  c_read_out_in_lookup_i2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      i2_valid && i2_hit && rdo_read_valid && (rdo_read_kind != RK_VICTIM)
      && (rdo_read_index == i2_index));

  c_pin_withheld_by_read_out :
  cover property (@(posedge clk) disable iff (!rst_n) i3_alloc && !lk_pin);

  // A request refused in I2 hits the last way of its set that is not quarantined, while the
  // tracker shows a miss of that set or asks for a yield in it
  wire [RFA_NUM_WAY-1:0] lookup_set_quarantined = er_quarantine[ca_lk_set*RFA_NUM_WAY+:RFA_NUM_WAY];
  wire set_waited_for = (tr_miss_valid && (tr_miss_set == ca_lk_set))
      || (tr_press_valid && (tr_press_set == ca_lk_set));

  c_refused_on_last_way :
  cover property (@(posedge clk) disable iff (!rst_n)
      i3_valid && ca_lk_hit && !lk_alloc
      && (lookup_set_quarantined == ~(RFA_NUM_WAY'(1) << ca_lk_way)) && set_waited_for);

  // A request allocated on a PEND way with a snoop wait
  c_alloc_on_snoop_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      i3_alloc && (ca_lk_state == WS_PEND) && (state_reg[lk_pin_index*3+:3] == WS_PEND)
      && snp_wait_reg[lk_pin_index]);

  // VICTIM PICK VETOES
  // Each veto of the pick is covered where a miss could otherwise be acknowledged, on its
  // own and beside others. A REACQ way of the miss line is taken without the vetoes.
  localparam integer UPD_SCRUB_SET = 3;
  localparam integer UPD_RDO_ACCEPT = 5;
  localparam integer UPD_YIELD = 7;
  localparam integer V_UNUSABLE = 0;
  localparam integer V_QRT_REQUEST = 1;
  localparam integer V_SCAN = 2;
  localparam integer V_YIELD_RECORD = 3;
  localparam integer V_SNOOP_TAKEN = 4;
  localparam integer V_SNOOPED = 5;
  localparam integer V_LOOKUP = 6;
  localparam integer NUM_VETO = 7;

  logic [NUM_VETO-1:0] veto;
  logic pick_open;
  always_comb begin
    pick_open = pick_miss_ok && (pick_own == '0);
    veto[V_UNUSABLE] = !pick_set_usable[pick_set];
    veto[V_QRT_REQUEST] = pick_qrt_valid && (pick_qrt_index == pick_cand_index);
    veto[V_SCAN] = (pick_qscan_index == pick_cand_index) && pick_marked[pick_cand_way];
    veto[V_YIELD_RECORD] = pick_cand_hits[UPD_YIELD];
    veto[V_SNOOP_TAKEN] = pick_snp_taken && (pick_snp_index == pick_cand_index);
    veto[V_SNOOPED] = pick_snooped[pick_cand_way];
    veto[V_LOOKUP] = pick_i3_pin && (pick_i3_index == pick_cand_index);
  end

  function automatic logic veto_alone(input logic [NUM_VETO-1:0] vetoes, input integer index);
    return vetoes == (NUM_VETO'(1) << index);
  endfunction

  c_veto_unusable :
  cover property (@(posedge clk) disable iff (!rst_n) pick_open && veto[V_UNUSABLE]);
  c_veto_unusable_alone :
  cover property (@(posedge clk) disable iff (!rst_n) pick_open && veto_alone(veto, V_UNUSABLE));
  c_veto_qrt_request :
  cover property (@(posedge clk) disable iff (!rst_n) pick_open && veto[V_QRT_REQUEST]);
  c_veto_qrt_request_alone :
  cover property (@(posedge clk) disable iff (!rst_n) pick_open && veto_alone(veto, V_QRT_REQUEST));
  c_veto_scan :
  cover property (@(posedge clk) disable iff (!rst_n) pick_open && veto[V_SCAN]);
  c_veto_scan_alone :
  cover property (@(posedge clk) disable iff (!rst_n) pick_open && veto_alone(veto, V_SCAN));
  c_veto_yield_record :
  cover property (@(posedge clk) disable iff (!rst_n) pick_open && veto[V_YIELD_RECORD]);
  c_veto_yield_record_alone :
  cover property (@(posedge clk) disable iff (!rst_n) pick_open && veto_alone(
      veto, V_YIELD_RECORD
  ));
  c_veto_snoop_taken :
  cover property (@(posedge clk) disable iff (!rst_n) pick_open && veto[V_SNOOP_TAKEN]);
  c_veto_snoop_taken_alone :
  cover property (@(posedge clk) disable iff (!rst_n) pick_open && veto_alone(veto, V_SNOOP_TAKEN));

  // DECISIONS THAT THE PICK DOES NOT READ
  // The tag-stage proof shows that a quarantined way, a scrub start or its record, a
  // read-out accept or its record and a yield take never name the candidate that the pick
  // takes, so the pick has no veto for them.
  wire pick_takes_candidate = victim_take && (pick_own == '0);

  a_pick_not_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_takes_candidate |-> !er_quarantine[pick_cand_index]);

  a_pick_not_on_scrub_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_takes_candidate |-> !pick_cand_hits[UPD_SCRUB_SET]
      && !(pick_scrub_set && (pick_scrub_index == pick_cand_index)));

  a_pick_not_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_takes_candidate |-> !pick_cand_hits[UPD_RDO_ACCEPT]
      && !(pick_rdo_valid && (pick_rdo_index == pick_cand_index)));

  a_pick_not_on_yield_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_takes_candidate |-> !(pick_yield_fire && (pick_yield_index == pick_cand_index)));

  // A chain end one cycle after a yield read-out of its way, dropped by the tag stage
  c_chain_end_after_yield_read :
  cover property (@(posedge clk) disable iff (!rst_n) tr_chain_end_valid && chain_end_stale);

  // A scrub dropped at its take because a miss names its set, and the same on the way that
  // is the victim candidate of that set
  wire [`RFA_SET_W-1:0] scrub_set = scrub_ptr[`RFA_SET_W+`RFA_WAY_W-1:`RFA_WAY_W];
  wire scrub_dropped_for_miss = (scrub_next_kind == PS_SCRUB) && scrub_set_missing
      && !scrub_pick_clash;

  c_scrub_dropped_for_miss :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_dropped_for_miss);
  c_scrub_dropped_on_candidate :
  cover property (@(posedge clk) disable iff (!rst_n)
      scrub_dropped_for_miss
      && (pick_cand_way_reg[scrub_set*`RFA_WAY_W+:`RFA_WAY_W] == scrub_ptr[`RFA_WAY_W-1:0]));

endmodule

bind rfa_cache rfa_cache_sva u_rfa_cache_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ca_rd_ok          (ca_rd_ok),
    .ca_wr_ok_int      (ca_wr_ok_int),
    .ca_wr_ok_fp       (ca_wr_ok_fp),
    .ca_cmp_ok_int     (ca_cmp_ok_int),
    .ca_cmp_ok_fp      (ca_cmp_ok_fp),
    .is_valid          (is_valid),
    .is_set            (is_set),
    .is_way            (is_way),
    .is_bank           (is_bank),
    .is_skip_read      (is_skip_read),
    .is_opc            (is_opc),
    .is_offset_bank    (is_offset[OFFSET_W-1-:RFA_BANK_W]),
    .op_valid          (op_valid),
    .a5_valid_reg      (a5_valid_reg),
    .a5_index_reg      (a5_index_reg),
    .a5_bank_reg       (a5_bank_reg),
    .a5_two_reg        (a5_two_reg),
    .a6_valid_reg      (a6_valid_reg),
    .a6_index_reg      (a6_index_reg),
    .a6_bank_reg       (a6_bank_reg),
    .a6_two_reg        (a6_two_reg),
    .a7_valid_reg      (a7_valid_reg),
    .a7_index_reg      (a7_index_reg),
    .a7_bank_reg       (a7_bank_reg),
    .a7_two_reg        (a7_two_reg),
    .late_valid_reg    (late_valid_reg[9:8]),
    .fadd_valid_reg    (late_valid_reg[12:11]),
    .late_two_reg      (late_two_reg[9:8]),
    .bank_en           (bank_en),
    .bank_we           (bank_we),
    .atomic_rd5        (atomic_rd5),
    .pseudo_rd5        (pseudo_rd5),
    .q5_kind_reg       (q5_kind),
    .q5_beat_reg       (q5_beat),
    .q8_kind_reg       (q8_kind),
    .q8_wmask_reg      (q8_wmask),
    .sel_kind          (sel_kind),
    .scrub_ptr         (scrub_ptr),
    .xr_need           (xr_need),
    .xr_valid          (xr_valid),
    .xc_valid          (xc_valid),
    .xr_gran           (xr_gran),
    .xr_wr_en          (xr_wr_en),
    .xr_status         (xr_status),
    .inflight          (inflight),
    .way_state         (way_state),
    .ca_fill_ready     (ca_fill_ready),
    .co_fill_set       (co_fill_set),
    .co_fill_way       (co_fill_way),
    .ca_rdo_ready      (ca_rdo_ready),
    .ca_rdo_data_valid (ca_rdo_data_valid),
    .ca_miss_ack       (ca_miss_ack),
    .ca_yld_valid      (ca_yld_valid),
    .co_yld_ready      (co_yld_ready),
    .ca_yld_set        (ca_yld_set),
    .ca_yld_way        (ca_yld_way),
    .ca_hold_valid     (ca_hold_valid),
    .ca_hold_set       (ca_hold_set),
    .ca_hold_way       (ca_hold_way),
    .co_fill_valid     (co_fill_valid),
    .co_rdo_valid      (co_rdo_valid),
    .busy_now          (u_issue.busy_now),
    .kept              (u_issue.kept),
    .cmp_now           (u_issue.cmp_now),
    .hold_due          (u_issue.hold_due),
    .hold_cmp_reg      (u_issue.hold_cmp_reg),
    .rs_cq_free        (rs_cq_free),
    .cq_room           (u_issue.cq_room),
    .tr_claim_valid    (tr_claim_valid),
    .blocked_reg       (u_issue.blocked_reg),
    .hold_room         (u_issue.hold_room),
    .tr_chain_end_valid(tr_chain_end_valid),
    .tr_chain_end_set  (tr_chain_end_set),
    .tr_chain_end_way  (tr_chain_end_way),
    .lk_pin            (u_tags.lk_pin),
    .lk_pin_index      (u_tags.lk_pin_index),
    .victim_take       (u_tags.victim_take),
    .victim_index      (u_tags.victim_index),
    .write_valid       (write_valid),
    .write_index       (write_index),
    .write1_valid      (write1_valid),
    .write1_index      (write1_index),
    .write_dirty       (write_dirty),
    .rdo_read_valid    (rdo_read_valid),
    .rdo_read_index    (rdo_read_index),
    .rdo_read_kind     (rdo_read_kind),
    .ca_rdo_dirty      (ca_rdo_dirty),
    .scrub_first       (u_issue.scrub_first),
    .scrub_go          (u_issue.scrub_go),
    .i2_valid          (u_tags.i2_valid),
    .i2_hit            (u_tags.i2_hit),
    .i2_index          (u_tags.i2_index),
    .i3_alloc          (u_tags.i3_alloc),
    .ca_lk_state       (ca_lk_state),
    .state_reg         (u_tags.state_reg),
    .snp_wait_reg      (u_tags.snp_wait_reg),
    .i3_valid          (u_tags.i3_valid),
    .lk_alloc          (lk_alloc),
    .ca_lk_hit         (ca_lk_hit),
    .ca_lk_set         (ca_lk_set),
    .ca_lk_way         (ca_lk_way),
    .er_quarantine     (er_quarantine),
    .tr_miss_valid     (tr_miss_valid),
    .tr_miss_set       (tr_miss_line[SET_W-1:0]),
    .tr_press_valid    (tr_press_valid),
    .tr_press_set      (tr_press_set),
    .keep_load_press   (u_tags.u_yield.load_press),
    .keep_load_evict   (u_tags.u_yield.load_evict),
    .keep_press_index  (u_tags.u_yield.press_index),
    .keep_scan_index   (u_tags.u_yield.qscan_reg),
    .keep_open_index   (u_tags.u_yield.yield_index),
    .keep_next         (u_tags.u_yield.keep_next),
    .keep_yield_open   (u_tags.u_yield.yield_valid_reg),
    .pick_miss_ok      (u_tags.u_victim.miss_ok),
    .pick_own          (u_tags.u_victim.miss_own),
    .pick_set          (u_tags.u_victim.miss_set),
    .pick_cand_way     (u_tags.u_victim.cand_way),
    .pick_cand_index   (u_tags.u_victim.cand_index),
    .pick_cand_hits    (u_tags.u_victim.cand_hits),
    .pick_set_usable   (u_tags.u_victim.set_usable),
    .pick_marked       (u_tags.u_victim.way_marked),
    .pick_snooped      (u_tags.u_victim.way_snooped),
    .pick_qrt_valid    (u_tags.u_victim.qrt_valid),
    .pick_qrt_index    (u_tags.u_victim.qrt_index),
    .pick_qscan_index  (u_tags.u_victim.qscan_index),
    .pick_snp_taken    (u_tags.u_victim.snp_taken_reg),
    .pick_snp_index    (u_tags.u_victim.snp_taken_index_reg),
    .pick_i3_pin       (u_tags.u_victim.i3_pin),
    .pick_i3_index     (u_tags.u_victim.i3_index),
    .pick_scrub_set    (u_tags.scrub_pin_set),
    .pick_scrub_index  (u_tags.scrub_pin_set_index),
    .pick_rdo_valid    (u_tags.rdo_accept_valid),
    .pick_rdo_index    (u_tags.rdo_accept_index),
    .pick_yield_fire   (u_tags.yield_fire),
    .pick_yield_index  (u_tags.yield_index),
    .pick_cand_way_reg (u_tags.u_victim.cand_way_reg),
    .chain_end_stale   (u_tags.u_update.chain_end_stale),
    .scrub_next_kind   (u_issue.next_kind_reg),
    .scrub_set_missing (u_issue.scrub_set_missing),
    .scrub_pick_clash  (u_issue.scrub_pick_clash)
);
