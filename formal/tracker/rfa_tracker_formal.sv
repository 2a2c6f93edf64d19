// Formal wrapper for rfa_tracker: same-line order on a symbolic line, and entries freed once.
module rfa_tracker_formal (
    input wire         clk,
    input wire         rst_n,
    input wire         lk_valid,
    input wire [ 45:0] lk_line,
    input wire         lk_alloc,
    input wire         ca_lk_hit,
    input wire [  5:0] ca_lk_set,
    input wire [  1:0] ca_lk_way,
    input wire [  2:0] ca_lk_state,
    input wire [  6:0] al_rid,
    input wire [  7:0] al_seq,
    input wire [  4:0] al_opc,
    input wire [  1:0] al_size,
    input wire [ 51:0] al_addr,
    input wire [255:0] al_opnd,
    input wire [  7:0] al_pool,
    input wire [  7:0] ca_rd_ok,
    input wire [  7:0] ca_wr_ok_int,
    input wire [  7:0] ca_wr_ok_fp,
    input wire         ca_cmp_ok_int,
    input wire         ca_cmp_ok_fp,
    input wire         rs_free_valid,
    input wire [  5:0] rs_free_entry,
    input wire [ 63:0] ca_set_usable,
    input wire         ca_miss_ack,
    input wire [  5:0] ca_miss_set,
    input wire [  1:0] ca_miss_way,
    input wire [  2:0] ca_ev_valid,
    input wire [ 17:0] ca_ev_set,
    input wire [  5:0] ca_ev_way,
    input wire         co_hold_valid,
    input wire [  5:0] co_hold_set,
    input wire [  1:0] co_hold_way,
    input wire         co_tmo_valid,
    input wire [  5:0] co_tmo_set,
    input wire [  1:0] co_tmo_way,
    input wire         rs_tret_ready,
    input wire         ca_ev_lost_yield,
    input wire [  1:0] ca_hold_valid,
    input wire [ 11:0] ca_hold_set,
    input wire [  3:0] ca_hold_way,
    input wire         follow             // picks the allocations to follow
);

  localparam integer N = 64;

  wire         tr_alloc_ok;
  wire         is_valid;
  wire [  5:0] is_entry;
  wire [  5:0] is_set;
  wire [  1:0] is_way;
  wire [  2:0] is_bank;
  wire [  1:0] is_skip_read;
  wire [  4:0] is_opc;
  wire [  1:0] is_size;
  wire [  5:0] is_offset;
  wire [  6:0] is_rid;
  wire [  7:0] is_seq;
  wire [  7:0] is_pool;
  wire         op_valid;
  wire [255:0] op_opnd;
  wire         op_dbe;
  wire         tr_miss_valid;
  wire [ 45:0] tr_miss_line;
  wire         tr_press_valid;
  wire [  5:0] tr_press_set;
  wire [  1:0] tr_press_way;
  wire         tr_chain_end_valid;
  wire [  5:0] tr_chain_end_set;
  wire [  1:0] tr_chain_end_way;
  wire         tr_hold_done_valid;
  wire [  5:0] tr_hold_done_set;
  wire [  1:0] tr_hold_done_way;
  wire         tr_tret_valid;
  wire [  5:0] tr_tret_entry;
  wire [  6:0] tr_tret_rid;
  wire [  7:0] tr_tret_seq;
  wire [  7:0] tr_tret_pool;
  wire         tr_ce;
  wire         tr_ue;
  wire [  9:0] tr_err_syndrome;
  wire [  5:0] tr_err_row;

  // I2 VALID
  reg          al_valid;

  rfa_tracker u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .lk_valid          (lk_valid),
      .lk_line           (lk_line),
      .lk_alloc          (lk_alloc),
      .ca_lk_hit         (ca_lk_hit),
      .ca_lk_set         (ca_lk_set),
      .ca_lk_way         (ca_lk_way),
      .ca_lk_state       (ca_lk_state),
      .tr_alloc_ok       (tr_alloc_ok),
      .al_valid          (al_valid),
      .al_rid            (al_rid),
      .al_seq            (al_seq),
      .al_opc            (al_opc),
      .al_size           (al_size),
      .al_addr           (al_addr),
      .al_opnd           (al_opnd),
      .al_pool           (al_pool),
      .ca_rd_ok          (ca_rd_ok),
      .ca_wr_ok_int      (ca_wr_ok_int),
      .ca_wr_ok_fp       (ca_wr_ok_fp),
      .ca_cmp_ok_int     (ca_cmp_ok_int),
      .ca_cmp_ok_fp      (ca_cmp_ok_fp),
      .is_valid          (is_valid),
      .is_entry          (is_entry),
      .is_set            (is_set),
      .is_way            (is_way),
      .is_bank           (is_bank),
      .is_skip_read      (is_skip_read),
      .is_opc            (is_opc),
      .is_size           (is_size),
      .is_offset         (is_offset),
      .is_rid            (is_rid),
      .is_seq            (is_seq),
      .is_pool           (is_pool),
      .op_valid          (op_valid),
      .op_opnd           (op_opnd),
      .op_dbe            (op_dbe),
      .rs_free_valid     (rs_free_valid),
      .rs_free_entry     (rs_free_entry),
      .tr_miss_valid     (tr_miss_valid),
      .tr_miss_line      (tr_miss_line),
      .ca_set_usable     (ca_set_usable),
      .ca_miss_ack       (ca_miss_ack),
      .ca_miss_set       (ca_miss_set),
      .ca_miss_way       (ca_miss_way),
      .ca_ev_valid       (ca_ev_valid),
      .ca_ev_set         (ca_ev_set),
      .ca_ev_way         (ca_ev_way),
      .ca_ev_lost_yield  (ca_ev_lost_yield),
      .ca_hold_valid     (ca_hold_valid),
      .ca_hold_set       (ca_hold_set),
      .ca_hold_way       (ca_hold_way),
      .tr_press_valid    (tr_press_valid),
      .tr_press_set      (tr_press_set),
      .tr_press_way      (tr_press_way),
      .tr_chain_end_valid(tr_chain_end_valid),
      .tr_chain_end_set  (tr_chain_end_set),
      .tr_chain_end_way  (tr_chain_end_way),
      .co_hold_valid     (co_hold_valid),
      .co_hold_set       (co_hold_set),
      .co_hold_way       (co_hold_way),
      .tr_hold_done_valid(tr_hold_done_valid),
      .tr_hold_done_set  (tr_hold_done_set),
      .tr_hold_done_way  (tr_hold_done_way),
      .co_tmo_valid      (co_tmo_valid),
      .co_tmo_set        (co_tmo_set),
      .co_tmo_way        (co_tmo_way),
      .tr_tret_valid     (tr_tret_valid),
      .tr_tret_entry     (tr_tret_entry),
      .tr_tret_rid       (tr_tret_rid),
      .tr_tret_seq       (tr_tret_seq),
      .tr_tret_pool      (tr_tret_pool),
      .rs_tret_ready     (rs_tret_ready),
      .tr_ce             (tr_ce),
      .tr_ue             (tr_ue),
      .tr_err_syndrome   (tr_err_syndrome),
      .tr_err_row        (tr_err_row)
  );

  // RESET AT START
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // DUT STATE
  wire [   N-1:0] en_valid = u_dut.en_valid_reg;
  wire [   N-1:0] en_head = u_dut.en_head_reg;
  wire [   N-1:0] en_queued = u_dut.en_queued_reg;
  wire [   N-1:0] ch_valid = u_dut.ch_valid_reg;
  wire [N*46-1:0] ch_line = u_dut.ch_line_reg;
  wire [ N*6-1:0] ch_tail = u_dut.ch_tail_reg;
  wire [   N-1:0] removed_next = u_dut.en_tret_next & ~u_dut.en_tret_reg;
  wire            alloc = al_valid;
  wire [     5:0] alloc_entry = u_dut.i2_entry_reg;
  wire [    45:0] alloc_line = u_dut.i2_line_reg;
  wire            pick_valid = u_dut.pick_valid;
  wire [     5:0] pick_entry = u_dut.pick_entry;
  wire            tret_free = tr_tret_valid && rs_tret_ready;

  // ENVIRONMENT
  // Ingress allocates in I2 exactly the request it looked up with lk_alloc in I1, and only
  // with tr_alloc_ok. rfa_resp frees an entry once, after it has issued.
  reg  [   N-1:0] issued_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      al_valid <= 1'b0;
    end else begin
      al_valid <= lk_valid && lk_alloc;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg <= {N{1'b0}};
    end else begin
      if (pick_valid) issued_reg[pick_entry] <= 1'b1;
      if (rs_free_valid) issued_reg[rs_free_entry] <= 1'b0;
    end
  end

  // The cache never hands one way to two live chains. The counterexample without this
  // assumption is two chains on one (set, way), where one timeout or hold matches both.
  reg     ways_unique;
  integer a;
  integer b;
  always @(*) begin
    ways_unique = 1'b1;
    for (a = 0; a < N; a = a + 1) begin
      for (b = a + 1; b < N; b = b + 1) begin
        if (ch_valid[a] && ch_valid[b] && u_dut.ch_has_way_reg[a] && u_dut.ch_has_way_reg[b]
            && (u_dut.ch_set_reg[a*6+:6] == u_dut.ch_set_reg[b*6+:6])
            && (u_dut.ch_way_reg[a*2+:2] == u_dut.ch_way_reg[b*2+:2])) begin
          ways_unique = 1'b0;
        end
      end
    end
  end

  // A lookup hit names a way that no chain of another line holds, and the set comes from
  // the line, as the tag stage does.
  reg lookup_way_free;
  always @(*) begin
    lookup_way_free = !(u_dut.i2_start_reg && u_dut.i2_has_way_reg
                        && (u_dut.i2_set_reg == ca_lk_set) && (u_dut.i2_way_reg == ca_lk_way)
                        && (alloc_line != lk_line));
    for (a = 0; a < N; a = a + 1) begin
      if (ch_valid[a] && u_dut.ch_has_way_reg[a] && (u_dut.ch_set_reg[a*6+:6] == ca_lk_set)
          && (u_dut.ch_way_reg[a*2+:2] == ca_lk_way) && (ch_line[a*46+:46] != lk_line)) begin
        lookup_way_free = 1'b0;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (ways_unique);
      assume (!(lk_valid && ca_lk_hit && (ca_lk_state != 3'd0)) || lookup_way_free);
      assume (!lk_valid || (ca_lk_set == lk_line[5:0]));
      assume (!ca_miss_ack || (ca_miss_set == tr_miss_line[5:0]));
      assume (!lk_alloc || (lk_valid && tr_alloc_ok));
      assume (!rs_free_valid || issued_reg[rs_free_entry]);
      assume (!(rs_free_valid && tret_free && (rs_free_entry == tr_tret_entry)));
    end
  end

  // SYMBOLIC LINE
  // A register without reset or initial value starts anywhere and then holds.
  reg [45:0] sym_line;
  always @(posedge clk) sym_line <= sym_line;

  wire sym_alloc = alloc && (alloc_line == sym_line);

  // FOLLOWED PAIR
  // The first followed allocation to the line is older, the second younger.
  reg older_live_reg;
  reg [5:0] older_entry_reg;
  reg younger_live_reg;
  reg [5:0] younger_entry_reg;
  reg younger_taken_reg;

  wire older_gone = (pick_valid && (pick_entry == older_entry_reg))
                    || removed_next[older_entry_reg];
  wire younger_gone = (pick_valid && (pick_entry == younger_entry_reg))
                      || removed_next[younger_entry_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      older_live_reg    <= 1'b0;
      younger_live_reg  <= 1'b0;
      younger_taken_reg <= 1'b0;
    end else begin
      if (older_live_reg && older_gone) older_live_reg <= 1'b0;
      if (younger_live_reg && younger_gone) younger_live_reg <= 1'b0;
      // a timeout can remove an entry in the cycle it is allocated
      if (sym_alloc && follow && !older_live_reg && !younger_taken_reg) begin
        older_live_reg  <= !removed_next[alloc_entry];
        older_entry_reg <= alloc_entry;
      end else if (sym_alloc && follow && older_live_reg && !younger_taken_reg) begin
        younger_live_reg  <= !removed_next[alloc_entry];
        younger_taken_reg <= 1'b1;
        younger_entry_reg <= alloc_entry;
      end
    end
  end

  // YOUNGEST ENTRY OF THE LINE
  reg       last_valid_reg;
  reg [5:0] last_entry_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
    end else if (sym_alloc) begin
      last_valid_reg <= 1'b1;
      last_entry_reg <= alloc_entry;
    end
  end

  // CHAINS OF THE LINE
  reg     [6:0] sym_chains;
  reg           tail_ok;
  integer       c;
  always @(*) begin
    sym_chains = 7'd0;
    tail_ok    = 1'b1;
    for (c = 0; c < N; c = c + 1) begin
      if (ch_valid[c] && (ch_line[c*46+:46] == sym_line)) begin
        sym_chains = sym_chains + 7'd1;
        if (!last_valid_reg || (ch_tail[c*6+:6] != last_entry_reg)) tail_ok = 1'b0;
      end
    end
  end

  // FREED ONCE
  reg [N-1:0] freed_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      freed_reg <= {N{1'b0}};
    end else begin
      if (alloc) freed_reg[alloc_entry] <= 1'b0;
      if (rs_free_valid) freed_reg[rs_free_entry] <= 1'b1;
      if (tret_free) freed_reg[tr_tret_entry] <= 1'b1;
    end
  end

  // PROPERTIES
  always @(*) begin
    if (started && rst_n) begin
      a_line_order :
      assert (!(pick_valid && younger_live_reg && (pick_entry == younger_entry_reg))
                             || !older_live_reg);
      a_head_issue :
      assert (!pick_valid || (en_valid[pick_entry] && en_head[pick_entry]
                                             && en_queued[pick_entry]));
      a_one_chain : assert (sym_chains <= 7'd1);
      a_tail_youngest : assert (tail_ok);
      a_alloc_free_entry : assert (!alloc || !en_valid[alloc_entry]);
      a_tret_once :
      assert (!tret_free || (en_valid[tr_tret_entry] && !freed_reg[tr_tret_entry]
                                           && !issued_reg[tr_tret_entry]));
      a_free_live : assert (!rs_free_valid || !freed_reg[rs_free_entry]);
    end
  end

endmodule
