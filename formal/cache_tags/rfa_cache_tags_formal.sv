// Formal wrapper for rfa_cache_tags: pinned ways are never victims and a line has one way.
module rfa_cache_tags_formal (
    input wire         clk,
    input wire         rst_n,
    input wire         lk_valid,
    input wire [ 45:0] lk_line,
    input wire         lk_alloc,
    input wire         tr_chain_end_valid,
    input wire [  5:0] tr_chain_end_set,
    input wire [  1:0] tr_chain_end_way,
    input wire         co_snp_valid,
    input wire [ 45:0] co_snp_line,
    input wire         tr_miss_valid,
    input wire [ 45:0] tr_miss_line,
    input wire         co_mb_ok,
    input wire         tr_press_valid,
    input wire [  5:0] tr_press_set,
    input wire [  1:0] tr_press_way,
    input wire         co_yld_ready,
    input wire [255:0] er_quarantine,
    input wire         fill_done_valid,
    input wire [  7:0] fill_done_index,
    input wire         fill_poison,
    input wire [  7:0] fill_poison_index,
    input wire         rdo_accept_valid,
    input wire [  7:0] rdo_accept_index,
    input wire         rdo_read_valid,
    input wire [  7:0] rdo_read_index,
    input wire [  1:0] rdo_read_kind,
    input wire         write_valid,
    input wire [  7:0] write_index,
    input wire         write_poison,
    input wire         write_dirty,
    input wire         write1_valid,
    input wire [  7:0] write1_index,
    input wire         write1_poison,
    input wire         scrub_pin_set,
    input wire [  7:0] scrub_pin_set_index,
    input wire         scrub_pin_clear,
    input wire [  7:0] scrub_pin_clear_index,
    input wire         scrub_poison
);

  localparam [2:0] WS_INV = 3'd0;
  localparam [1:0] RK_YIELD = 2'd2;

  wire         ca_lk_hit;
  wire [  5:0] ca_lk_set;
  wire [  1:0] ca_lk_way;
  wire [  2:0] ca_lk_state;
  wire [  2:0] ca_snp_kind;
  wire [  5:0] ca_snp_set;
  wire [  1:0] ca_snp_way;
  wire         ca_miss_ack;
  wire [  5:0] ca_miss_set;
  wire [  1:0] ca_miss_way;
  wire         ca_vic_valid;
  wire [ 45:0] ca_vic_line;
  wire [ 63:0] ca_set_usable;
  wire [  1:0] ca_hold_valid;
  wire [ 11:0] ca_hold_set;
  wire [  3:0] ca_hold_way;
  wire         ca_yld_valid;
  wire [  5:0] ca_yld_set;
  wire [  1:0] ca_yld_way;
  wire [ 45:0] ca_yld_line;
  wire         ca_qrt_valid;
  wire [  5:0] ca_qrt_set;
  wire [  1:0] ca_qrt_way;
  wire [767:0] way_state;
  wire [255:0] way_pinned;
  wire [255:0] way_rdo_due;
  wire [255:0] way_dirty;
  wire [255:0] way_victim_dirty;
  wire [255:0] way_yield;

  rfa_cache_tags u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lk_valid             (lk_valid),
      .lk_line              (lk_line),
      .lk_alloc             (lk_alloc),
      .tr_chain_end_valid   (tr_chain_end_valid),
      .tr_chain_end_set     (tr_chain_end_set),
      .tr_chain_end_way     (tr_chain_end_way),
      .co_snp_valid         (co_snp_valid),
      .co_snp_line          (co_snp_line),
      .tr_miss_valid        (tr_miss_valid),
      .tr_miss_line         (tr_miss_line),
      .co_mb_ok             (co_mb_ok),
      .tr_press_valid       (tr_press_valid),
      .tr_press_set         (tr_press_set),
      .tr_press_way         (tr_press_way),
      .co_yld_ready         (co_yld_ready),
      .er_quarantine        (er_quarantine),
      .fill_done_valid      (fill_done_valid),
      .fill_done_index      (fill_done_index),
      .fill_poison          (fill_poison),
      .fill_poison_index    (fill_poison_index),
      .rdo_accept_valid     (rdo_accept_valid),
      .rdo_accept_index     (rdo_accept_index),
      .rdo_read_valid       (rdo_read_valid),
      .rdo_read_index       (rdo_read_index),
      .rdo_read_kind        (rdo_read_kind),
      .write_valid          (write_valid),
      .write_index          (write_index),
      .write_poison         (write_poison),
      .write_dirty          (write_dirty),
      .write1_valid         (write1_valid),
      .write1_index         (write1_index),
      .write1_poison        (write1_poison),
      .scrub_pin_set        (scrub_pin_set),
      .scrub_pin_set_index  (scrub_pin_set_index),
      .scrub_pin_clear      (scrub_pin_clear),
      .scrub_pin_clear_index(scrub_pin_clear_index),
      .scrub_poison         (scrub_poison),
      .ca_lk_hit            (ca_lk_hit),
      .ca_lk_set            (ca_lk_set),
      .ca_lk_way            (ca_lk_way),
      .ca_lk_state          (ca_lk_state),
      .ca_snp_kind          (ca_snp_kind),
      .ca_snp_set           (ca_snp_set),
      .ca_snp_way           (ca_snp_way),
      .ca_miss_ack          (ca_miss_ack),
      .ca_miss_set          (ca_miss_set),
      .ca_miss_way          (ca_miss_way),
      .ca_vic_valid         (ca_vic_valid),
      .ca_vic_line          (ca_vic_line),
      .ca_set_usable        (ca_set_usable),
      .ca_hold_valid        (ca_hold_valid),
      .ca_hold_set          (ca_hold_set),
      .ca_hold_way          (ca_hold_way),
      .ca_yld_valid         (ca_yld_valid),
      .ca_yld_set           (ca_yld_set),
      .ca_yld_way           (ca_yld_way),
      .ca_yld_line          (ca_yld_line),
      .ca_qrt_valid         (ca_qrt_valid),
      .ca_qrt_set           (ca_qrt_set),
      .ca_qrt_way           (ca_qrt_way),
      .way_state            (way_state),
      .way_pinned           (way_pinned),
      .way_rdo_due          (way_rdo_due),
      .way_dirty            (way_dirty),
      .way_victim_dirty     (way_victim_dirty),
      .way_yield            (way_yield)
  );

  // RESET AT START
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // ENVIRONMENT
  // The pipeline never sets and clears a scrub pin of one way in one cycle, fills only a
  // PEND way, accepts a read-out only for a PEND, HELD or SNOOPED way and reads a snoop or
  // yield line only once it is SNOOPED. The tracker asks for a line only when the set
  // holds it in no way other than an INV or REACQ one.
  localparam [2:0] WS_REACQ = 3'd5;
  localparam [2:0] WS_PEND = 3'd1;
  localparam [2:0] WS_HELD = 3'd3;
  localparam [2:0] WS_SNOOPED = 3'd4;
  localparam [1:0] RK_VICTIM = 2'd0;
  reg     line_present;
  integer w;
  always @(*) begin
    line_present = 1'b0;
    for (w = 0; w < 4; w = w + 1) begin
      if ((way_state[{tr_miss_line[5:0], w[1:0]}*3+:3] != WS_INV)
          && (way_state[{tr_miss_line[5:0], w[1:0]}*3+:3] != WS_REACQ)
          && (u_dut.tag_reg[{tr_miss_line[5:0], w[1:0]}] == tr_miss_line[45:6])) begin
        line_present = 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!(scrub_pin_set && scrub_pin_clear && (scrub_pin_set_index == scrub_pin_clear_index)));
      assume (!(tr_miss_valid && line_present));
      assume (!fill_done_valid || (way_state[fill_done_index*3+:3] == WS_PEND));
      assume (!rdo_accept_valid || (way_state[rdo_accept_index*3+:3] == WS_PEND)
              || (way_state[rdo_accept_index*3+:3] == WS_HELD)
              || (way_state[rdo_accept_index*3+:3] == WS_SNOOPED));
      assume (!(rdo_read_valid && (rdo_read_kind != RK_VICTIM))
              || (way_state[rdo_read_index*3+:3] == WS_SNOOPED));
    end
  end

  // SYMBOLIC WAYS
  // Registers without reset or initial value start anywhere and then hold.
  reg [7:0] sym_way;
  reg [1:0] sym_other;
  always @(posedge clk) begin
    sym_way   <= sym_way;
    sym_other <= sym_other;
  end

  wire [ 7:0] other_way = {sym_way[7:2], sym_other};
  wire [ 7:0] lk_index = {lk_line[5:0], ca_lk_way};
  wire [ 7:0] miss_index = {tr_miss_line[5:0], ca_miss_way};
  wire        lk_pin = lk_valid && lk_alloc && ca_lk_hit;

  // PINS SEEN FROM OUTSIDE
  // A pin is taken by a hit with allocation or by a miss, and dropped by the chain end or
  // a yield read-out. A fill pin lasts from the miss to the fill, a scrub pin from its set
  // to its clear.
  reg         chain_held_reg;
  reg         fill_held_reg;
  reg         scrub_held_reg;
  reg         line_known_reg;
  reg  [45:0] line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_held_reg <= 1'b0;
      fill_held_reg  <= 1'b0;
      scrub_held_reg <= 1'b0;
      line_known_reg <= 1'b0;
    end else begin
      if ((lk_pin && (lk_index == sym_way)) || (ca_miss_ack && (miss_index == sym_way))) begin
        chain_held_reg <= 1'b1;
      end else if ((tr_chain_end_valid && ({tr_chain_end_set, tr_chain_end_way} == sym_way))
                   || (rdo_read_valid && (rdo_read_kind == RK_YIELD) && (rdo_read_index == sym_way))) begin
        chain_held_reg <= 1'b0;
      end

      if (ca_miss_ack && (miss_index == sym_way)) begin
        fill_held_reg <= 1'b1;
      end else if (fill_done_valid && (fill_done_index == sym_way)) begin
        fill_held_reg <= 1'b0;
      end

      if (scrub_pin_set && (scrub_pin_set_index == sym_way)) begin
        scrub_held_reg <= 1'b1;
      end else if (scrub_pin_clear && (scrub_pin_clear_index == sym_way)) begin
        scrub_held_reg <= 1'b0;
      end

      if (ca_miss_ack && (miss_index == sym_way)) begin
        line_known_reg <= 1'b1;
        line_reg       <= tr_miss_line;
      end
    end
  end

  // Pins dropped in this cycle are gone before the victim pick of the same cycle.
  wire chain_drop = (tr_chain_end_valid && ({tr_chain_end_set, tr_chain_end_way} == sym_way))
      || (rdo_read_valid && (rdo_read_kind == RK_YIELD) && (rdo_read_index == sym_way));
  wire fill_drop = fill_done_valid && (fill_done_index == sym_way);
  wire scrub_drop = scrub_pin_clear && (scrub_pin_clear_index == sym_way);
  wire chain_pin_now = chain_held_reg && !chain_drop;
  wire fill_pin_now = fill_held_reg && !fill_drop;
  wire scrub_pin_now = scrub_held_reg && !scrub_drop;

  wire victim_here = ca_miss_ack && (miss_index == sym_way);
  wire [39:0] tag_here = u_dut.tag_reg[sym_way];
  wire [39:0] tag_other = u_dut.tag_reg[other_way];
  wire [2:0] state_here = way_state[sym_way*3+:3];
  wire [2:0] state_other = way_state[other_way*3+:3];

  // PROPERTIES
  always @(*) begin
    if (started && rst_n) begin
      a_victim_no_fill_pin : assert (!victim_here || !fill_pin_now);
      a_victim_no_scrub_pin : assert (!victim_here || !scrub_pin_now);
      a_victim_own_line :
      assert (!victim_here || !chain_pin_now || (line_known_reg && (tr_miss_line == line_reg)));
      a_victim_quarantine :
      assert (!victim_here || !er_quarantine[sym_way] || (line_known_reg && (tr_miss_line == line_reg)));
      a_hit_same_cycle :
      assert (!(lk_pin && ca_miss_ack && (lk_index == miss_index)) || (lk_line == tr_miss_line));
      a_pinned_flag :
      assert (!(chain_held_reg || fill_held_reg || scrub_held_reg) || way_pinned[sym_way]);
      a_one_way :
      assert (!((state_here != WS_INV) && (state_other != WS_INV) && (tag_here == tag_other))
                          || (sym_other == sym_way[1:0]));
    end
  end

endmodule
