// Formal wrapper for rfa_tracker: same-line order and chain integrity at a small size.
`include "rfa_widths.vh"

module rfa_tracker_formal #(
    parameter integer NUM_ENTRY  = 4,
    parameter integer ENTRY_W    = $clog2(NUM_ENTRY),
    parameter integer LINE_SEL_W = 1                   // lines 0 and 1 only
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     lk_valid,
    input wire [  `RFA_LINE_W-1:0] lk_line,
    input wire                     admit,            // ingress admits the request in I2
    input wire                     ca_lk_hit,
    input wire [   `RFA_SET_W-1:0] ca_lk_set,
    input wire [   `RFA_WAY_W-1:0] ca_lk_way,
    input wire [              2:0] ca_lk_state,
    input wire [   `RFA_RID_W-1:0] al_rid,
    input wire [   `RFA_SEQ_W-1:0] al_seq,
    input wire [   `RFA_OPC_W-1:0] al_opc,
    input wire [  `RFA_SIZE_W-1:0] al_size,
    input wire [  `RFA_ADDR_W-1:0] al_addr,
    input wire [  `RFA_OPND_W-1:0] al_opnd,
    input wire [  `RFA_POOL_W-1:0] al_pool,
    input wire [`RFA_NUM_BANK-1:0] ca_rd_ok,
    input wire [`RFA_NUM_BANK-1:0] ca_wr_ok_int,
    input wire [`RFA_NUM_BANK-1:0] ca_wr_ok_fp,
    input wire                     ca_cmp_ok_int,
    input wire                     ca_cmp_ok_fp,
    input wire                     rs_free_valid,
    input wire [      ENTRY_W-1:0] rs_free_entry,
    input wire [ `RFA_NUM_SET-1:0] ca_set_usable,
    input wire                     ca_miss_ack,
    input wire [   `RFA_SET_W-1:0] ca_miss_set,
    input wire [   `RFA_WAY_W-1:0] ca_miss_way,
    input wire [              2:0] ca_ev_valid,
    input wire [ 3*`RFA_SET_W-1:0] ca_ev_set,
    input wire [ 3*`RFA_WAY_W-1:0] ca_ev_way,
    input wire                     co_hold_valid,
    input wire [   `RFA_SET_W-1:0] co_hold_set,
    input wire [   `RFA_WAY_W-1:0] co_hold_way,
    input wire                     co_tmo_valid,
    input wire [   `RFA_SET_W-1:0] co_tmo_set,
    input wire [   `RFA_WAY_W-1:0] co_tmo_way,
    input wire                     rs_tret_ready,
    input wire                     ca_ev_lost_yield,
    input wire [              1:0] ca_hold_valid,
    input wire [ 2*`RFA_SET_W-1:0] ca_hold_set,
    input wire [ 2*`RFA_WAY_W-1:0] ca_hold_way,
    input wire [   `RFA_SET_W-1:0] co_rdo_set,
    input wire                     ca_lk_pend          // record's way is PEND, whatever it reports
);

  `include "rfa_defs.vh"

  localparam integer N = NUM_ENTRY;
  localparam integer IW = ENTRY_W;
  localparam integer LW = RFA_LINE_W;
  localparam integer SW = RFA_SET_W;
  localparam integer WW = RFA_WAY_W;
  localparam integer CNT_W = $clog2(NUM_ENTRY + 1);

  wire                        tr_alloc_ok;
  wire                        tr_alloc_two_ok;
  wire                        is_valid;
  wire [              IW-1:0] is_entry;
  wire [              SW-1:0] is_set;
  wire [              WW-1:0] is_way;
  wire [      RFA_BANK_W-1:0] is_bank;
  wire [                 1:0] is_skip_read;
  wire [       RFA_OPC_W-1:0] is_opc;
  wire [      RFA_SIZE_W-1:0] is_size;
  wire [                 5:0] is_offset;
  wire [       RFA_RID_W-1:0] is_rid;
  wire [       RFA_SEQ_W-1:0] is_seq;
  wire [      RFA_POOL_W-1:0] is_pool;
  wire                        op_valid;
  wire [      RFA_OPND_W-1:0] op_opnd;
  wire                        op_dbe;
  wire                        tr_miss_valid;
  wire [              LW-1:0] tr_miss_line;
  wire                        tr_miss_new;
  wire                        tr_press_valid;
  wire [              SW-1:0] tr_press_set;
  wire [              WW-1:0] tr_press_way;
  wire                        tr_rdo_wait;
  wire                        tr_chain_end_valid;
  wire [              SW-1:0] tr_chain_end_set;
  wire [              WW-1:0] tr_chain_end_way;
  wire                        tr_hold_done_valid;
  wire [              SW-1:0] tr_hold_done_set;
  wire [              WW-1:0] tr_hold_done_way;
  wire                        tr_tret_valid;
  wire [              IW-1:0] tr_tret_entry;
  wire [       RFA_RID_W-1:0] tr_tret_rid;
  wire [       RFA_SEQ_W-1:0] tr_tret_seq;
  wire [      RFA_POOL_W-1:0] tr_tret_pool;
  wire                        tr_ce;
  wire                        tr_ue;
  wire [RFA_OPND_CHECK_W-1:0] tr_err_syndrome;
  wire [              IW-1:0] tr_err_row;

  // I2 AND I3 OF THE INGRESS
  reg                         i2_look_reg;
  reg                         al_valid;
  wire                        lk_admit = i2_look_reg && admit && (al_valid ? tr_alloc_two_ok : tr_alloc_ok);

  rfa_tracker #(
      .NUM_ENTRY(NUM_ENTRY)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .lk_valid          (lk_valid),
      .lk_line           (lk_line),
      .lk_admit          (lk_admit),
      .ca_lk_hit         (ca_lk_hit),
      .ca_lk_set         (ca_lk_set),
      .ca_lk_way         (ca_lk_way),
      .ca_lk_state       (ca_lk_state),
      .tr_alloc_ok       (tr_alloc_ok),
      .tr_alloc_two_ok      (tr_alloc_two_ok),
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
      .tr_miss_new       (tr_miss_new),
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
      .co_rdo_set        (co_rdo_set),
      .tr_rdo_wait       (tr_rdo_wait),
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
  wire [      N-1:0] en_valid = u_dut.en_valid_reg;
  wire [      N-1:0] en_head = u_dut.en_head_reg;
  wire [      N-1:0] en_queued = u_dut.en_queued_reg;
  wire [      N-1:0] en_tail = u_dut.en_tail_reg;
  wire [      N-1:0] en_tret = u_dut.en_tret_reg;
  wire [   N*IW-1:0] en_chain = u_dut.en_chain_reg;
  wire [   N*IW-1:0] en_next = u_dut.en_next_reg;
  wire [      N-1:0] ch_valid = u_dut.u_chain.ch_valid_reg;
  wire [   N*LW-1:0] ch_line = u_dut.u_chain.ch_line_reg;
  wire [      N-1:0] ch_head_valid = u_dut.u_chain.ch_head_valid_reg;
  wire [   N*IW-1:0] ch_tail = u_dut.u_chain.ch_tail_reg;
  wire [N*CNT_W-1:0] ch_live = u_dut.u_chain.ch_live_reg;
  wire [N*CNT_W-1:0] ch_queued = u_dut.u_chain.ch_queued_reg;
  wire [      N-1:0] ch_has_way = u_dut.u_chain.ch_has_way_reg;
  wire [   N*SW-1:0] ch_set = u_dut.u_chain.ch_set_reg;
  wire [   N*WW-1:0] ch_way = u_dut.u_chain.ch_way_reg;
  wire               i2_valid = u_dut.u_chain.u_lookup.i2_valid_reg;
  wire               i2_hit = u_dut.u_chain.u_lookup.i2_hit_reg;
  wire [     IW-1:0] i2_chain = u_dut.u_chain.u_lookup.i2_chain_reg;
  wire [     LW-1:0] i2_line = u_dut.u_chain.u_lookup.i2_line_reg;
  wire               i3_start = u_dut.u_chain.u_lookup.i3_start_reg;
  wire [     IW-1:0] i3_chain = u_dut.u_chain.i3_chain;
  wire [     LW-1:0] i3_line = u_dut.u_chain.u_lookup.i3_line_reg;
  wire               i3_has_way = u_dut.u_chain.i3_has_way;
  wire [     IW-1:0] chain_pick = u_dut.u_chain.u_lookup.chain_pick_reg;
  wire [     IW-1:0] alloc_entry = u_dut.entry_pick_reg;
  wire               alloc_ok = u_dut.alloc_ok_reg;
  wire               alloc_two_ok = u_dut.alloc_two_ok_reg;
  wire [    2*N-1:0] ch_state = u_dut.u_chain.ch_state_reg;
  wire [      N-1:0] end_pick = u_dut.u_chain.end_pick_onehot;
  wire               miss_last_valid = u_dut.u_chain.u_ask.last_valid_reg;
  wire [     IW-1:0] miss_chain = u_dut.u_chain.u_ask.miss_chain_reg;
  wire [     IW-1:0] miss_last_chain = u_dut.u_chain.u_ask.last_chain_reg;
  wire               tret_valid = u_dut.tret_valid_reg;
  wire [     IW-1:0] tret_entry = u_dut.tret_entry_reg;
  wire [      N-1:0] removed_next = u_dut.en_tret_next & ~u_dut.en_tret_reg;
  wire [    N*N-1:0] older = u_dut.u_pick.u_age.older_reg;
  wire               pick_valid = u_dut.pick_valid;
  wire [     IW-1:0] pick_entry = u_dut.pick_entry;
  wire               tret_free = tr_tret_valid && rs_tret_ready;

  // The script cuts the issue requests, so every valid head may ask to issue in any cycle.
  wire [      N-1:0] issue_request = u_dut.u_pick.issue_request;

  // ENVIRONMENT
  // Ingress admits a request in I2 with the room flag for one entry, or for two behind an
  // allocation in I3, sends the admission on lk_admit and allocates the request in I3. The
  // cache acknowledges a miss that was shown and not new, never twice in a row, one cycle
  // after its decision. rfa_resp frees an entry once, after it has issued.
  reg  [      N-1:0] issued_reg;
  reg                ack_ok_reg;
  reg  [     SW-1:0] ack_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      i2_look_reg <= 1'b0;
      al_valid    <= 1'b0;
      ack_ok_reg  <= 1'b0;
    end else begin
      i2_look_reg <= lk_valid;
      al_valid    <= lk_admit;
      ack_ok_reg  <= tr_miss_valid && !tr_miss_new && !ca_miss_ack;
    end
    ack_set_reg <= tr_miss_line[SW-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg <= {N{1'b0}};
    end else begin
      if (pick_valid) issued_reg[pick_entry] <= 1'b1;
      if (rs_free_valid) issued_reg[rs_free_entry] <= 1'b0;
    end
  end

  // The cache never hands one way to two live chains, including a chain started in I3, and
  // a lookup record that hits names a way that no chain of another line holds. Without
  // these, one timeout or hold matches two chains. The tag stage keeps a freed way from the
  // victim pick until the tracker has had the LOST event, so there is no cycle of overlap.
  reg     ways_unique;
  reg     lookup_way_free;
  integer a;
  integer b;

  always @(*) begin
    ways_unique = 1'b1;
    for (a = 0; a < N; a = a + 1) begin
      for (b = a + 1; b < N; b = b + 1) begin
        if (ch_valid[a] && ch_valid[b] && ch_has_way[a] && ch_has_way[b]
            && (ch_set[a*SW+:SW] == ch_set[b*SW+:SW]) && (ch_way[a*WW+:WW] == ch_way[b*WW+:WW])) begin
          ways_unique = 1'b0;
        end
      end
    end
    lookup_way_free = 1'b1;
    for (a = 0; a < N; a = a + 1) begin
      if (ch_valid[a] && ch_has_way[a] && (ch_set[a*SW+:SW] == ca_lk_set)
          && (ch_way[a*WW+:WW] == ca_lk_way) && (ch_line[a*LW+:LW] != i3_line)) begin
        lookup_way_free = 1'b0;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (ways_unique);
      assume (!(al_valid && i3_start && i3_has_way) || lookup_way_free);
      assume (lk_line[LW-1:LINE_SEL_W] == {(LW - LINE_SEL_W) {1'b0}});
      assume (!al_valid || (ca_lk_set == i3_line[SW-1:0]));
      assume (!ca_miss_ack || (ack_ok_reg && (ca_miss_set == ack_set_reg)));
      assume (!rs_free_valid || issued_reg[rs_free_entry]);
      assume (!(rs_free_valid && tret_free && (rs_free_entry == tr_tret_entry)));
      assume ((issue_request & ~(en_valid & en_head)) == {N{1'b0}});
    end
  end

  // OUTSTANDING ACQUIRE OF EACH LINE
  // The tag stage marks a way PEND when it takes it for a miss and keeps it PEND until the
  // fill, so a record reads a PEND way only for a line whose acquire was acknowledged on
  // that way and has not filled. The acknowledge of the record's own I3 counts too, because
  // a victim pick in the record's I2 is folded into it.
  localparam integer NUM_LINE = 1 << LINE_SEL_W;
  localparam integer EV_FILL = 0;

  reg     [   NUM_LINE-1:0] pend_reg;
  reg     [NUM_LINE*SW-1:0] pend_set_reg;
  reg     [NUM_LINE*WW-1:0] pend_way_reg;
  wire    [   LINE_SEL_W-1:0] ack_line_sel = ch_line[miss_last_chain*LW+:LINE_SEL_W];
  wire    [   LINE_SEL_W-1:0] i3_line_sel = i3_line[LINE_SEL_W-1:0];
  integer                     p;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= {NUM_LINE{1'b0}};
    end else begin
      for (p = 0; p < NUM_LINE; p = p + 1) begin
        if (pend_reg[p] && ca_ev_valid[EV_FILL]
            && (ca_ev_set[EV_FILL*SW+:SW] == pend_set_reg[p*SW+:SW])
            && (ca_ev_way[EV_FILL*WW+:WW] == pend_way_reg[p*WW+:WW])) begin
          pend_reg[p] <= 1'b0;
        end
      end
      if (ca_miss_ack) begin
        pend_reg[ack_line_sel] <= 1'b1;
        pend_set_reg[ack_line_sel*SW+:SW] <= ca_miss_set;
        pend_way_reg[ack_line_sel*WW+:WW] <= ca_miss_way;
      end
    end
  end

  wire lookup_on_pend = (pend_reg[i3_line_sel]
                         && (pend_set_reg[i3_line_sel*SW+:SW] == ca_lk_set)
                         && (pend_way_reg[i3_line_sel*WW+:WW] == ca_lk_way))
      || (ca_miss_ack && (ch_line[miss_last_chain*LW+:LW] == i3_line)
          && (ca_miss_set == ca_lk_set) && (ca_miss_way == ca_lk_way));

  // A miss timeout names the way of an outstanding acquire, so never the way of a chain
  // that asks for its line. Only the head of a chain that holds its line asks to issue.
  reg tmo_on_need;
  reg issue_not_ready;
  always @(*) begin
    tmo_on_need = 1'b0;
    issue_not_ready = 1'b0;
    for (p = 0; p < N; p = p + 1) begin
      if (issue_request[p] && (ch_state[2*en_chain[p*IW+:IW]+:2] != 2'd0)) issue_not_ready = 1'b1;
    end
    for (p = 0; p < N; p = p + 1) begin
      if (co_tmo_valid && ch_valid[p] && ch_has_way[p] && (ch_state[2*p+:2] == 2'd3)
          && (ch_set[p*SW+:SW] == co_tmo_set) && (ch_way[p*WW+:WW] == co_tmo_way)) begin
        tmo_on_need = 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!tmo_on_need);
      assume (!issue_not_ready);
      assume (!(ca_lk_hit && (ca_lk_state == RFA_WS_PEND)) || ca_lk_pend);
      assume (!(ca_lk_hit && ca_lk_pend) || lookup_on_pend);
    end
  end

  // ALLOCATION ORDER AND LINE OF EVERY ENTRY
  // prior_reg[e*N+f] is set when entry f was allocated before entry e. Reset starts from an
  // arbitrary total order, and every allocation makes its entry the youngest.
  reg     [ N*N-1:0] prior_reg;
  reg     [N*LW-1:0] line_reg;
  reg     [   N-1:0] waiting_reg;
  integer            e;
  integer            f;
  integer            g;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < N; e = e + 1) begin
        for (f = 0; f < N; f = f + 1) begin
          prior_reg[e*N+f] <= (f < e);
        end
      end
      waiting_reg <= {N{1'b0}};
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        if ((pick_valid && (pick_entry == e[IW-1:0])) || removed_next[e]) begin
          waiting_reg[e] <= 1'b0;
        end
        if (al_valid && (alloc_entry == e[IW-1:0])) begin
          waiting_reg[e] <= !removed_next[e];
          line_reg[e*LW+:LW] <= i3_line;
          for (f = 0; f < N; f = f + 1) begin
            prior_reg[e*N+f] <= (f != e);
            prior_reg[f*N+e] <= 1'b0;
          end
        end
      end
    end
  end

  // FREED ONCE
  reg [N-1:0] freed_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      freed_reg <= {N{1'b0}};
    end else begin
      if (al_valid) freed_reg[alloc_entry] <= 1'b0;
      if (rs_free_valid) freed_reg[rs_free_entry] <= 1'b1;
      if (tret_free) freed_reg[tr_tret_entry] <= 1'b1;
    end
  end

  // INVARIANTS
  reg             order_ok;
  reg             prior_ok;
  reg             entry_ok;
  reg             line_ok;
  reg             cam_ok;
  reg             head_ok;
  reg             tail_ok;
  reg             link_ok;
  reg             count_ok;
  reg             lookup_ok;
  reg             i3_ok;
  reg             room_ok;
  reg             miss_ok;
  reg             shown_ok;
  reg [CNT_W-1:0] free_entries;
  reg [CNT_W-1:0] free_chains;
  reg             pick_ok;
  reg             release_ok;
  reg             age_ok;
  reg             fill_kept_ok;
  reg             pend_chain_ok;
  reg             pend_start_ok;
  reg [   IW-1:0] chain_e;
  reg [   IW-1:0] next_e;
  reg [   IW-1:0] tail_c;
  reg             found;
  reg [CNT_W-1:0] queued_count;
  reg [CNT_W-1:0] live_count;

  always @(*) begin
    order_ok = 1'b1;
    prior_ok = 1'b1;
    entry_ok = 1'b1;
    line_ok = 1'b1;
    cam_ok = 1'b1;
    head_ok = 1'b1;
    tail_ok = 1'b1;
    link_ok = 1'b1;
    count_ok = 1'b1;
    lookup_ok = 1'b1;
    i3_ok = 1'b1;
    room_ok = 1'b1;
    miss_ok = 1'b1;
    shown_ok = 1'b1;
    pick_ok = 1'b1;
    release_ok = 1'b1;
    age_ok = 1'b1;
    fill_kept_ok = 1'b1;
    pend_chain_ok = 1'b1;
    pend_start_ok = 1'b1;

    for (e = 0; e < N; e = e + 1) begin
      chain_e = en_chain[e*IW+:IW];
      next_e  = en_next[e*IW+:IW];
      tail_c  = ch_tail[chain_e*IW+:IW];

      // allocation order is a strict total order
      for (f = 0; f < N; f = f + 1) begin
        if ((f != e) && (prior_reg[e*N+f] == prior_reg[f*N+e])) prior_ok = 1'b0;
        if ((f == e) && prior_reg[e*N+f]) prior_ok = 1'b0;
        for (g = 0; g < N; g = g + 1) begin
          if (prior_reg[e*N+f] && prior_reg[f*N+g] && !prior_reg[e*N+g]) prior_ok = 1'b0;
        end
      end

      // the age matrix orders valid entries as they were allocated
      for (f = 0; f < N; f = f + 1) begin
        if (en_valid[e] && en_valid[f] && (f != e) && (older[e*N+f] != prior_reg[e*N+f])) begin
          age_ok = 1'b0;
        end
      end

      // lines stay among the few the lookup can name
      if (en_valid[e] && (line_reg[e*LW+LINE_SEL_W+:LW-LINE_SEL_W] != {(LW - LINE_SEL_W) {1'b0}})) begin
        line_ok = 1'b0;
      end
      if (ch_valid[e] && (ch_line[e*LW+LINE_SEL_W+:LW-LINE_SEL_W] != {(LW - LINE_SEL_W) {1'b0}})) begin
        line_ok = 1'b0;
      end

      // entry flags
      if (waiting_reg[e] != en_queued[e]) entry_ok = 1'b0;
      if (en_queued[e] && !en_valid[e]) entry_ok = 1'b0;
      if (en_head[e] && !en_queued[e]) entry_ok = 1'b0;
      if (en_tret[e] && (!en_valid[e] || en_queued[e] || issued_reg[e])) entry_ok = 1'b0;
      if (issued_reg[e] && (!en_valid[e] || en_queued[e])) entry_ok = 1'b0;
      if (tret_valid && (tret_entry == e[IW-1:0])
          && (!en_valid[e] || en_queued[e] || en_tret[e] || issued_reg[e])) begin
        entry_ok = 1'b0;
      end
      if (freed_reg[e] && en_valid[e]) entry_ok = 1'b0;

      // every valid entry is on a valid chain, a queued one on the chain of its line
      if (en_valid[e] && !ch_valid[chain_e]) line_ok = 1'b0;
      if (en_queued[e] && (ch_line[chain_e*LW+:LW] != line_reg[e*LW+:LW])) line_ok = 1'b0;

      // the tail of a chain is its youngest queued entry
      if (en_queued[e] && ch_head_valid[chain_e]) begin
        if (!en_queued[tail_c] || (en_chain[tail_c*IW+:IW] != chain_e)) tail_ok = 1'b0;
        if ((tail_c != e[IW-1:0]) && !prior_reg[tail_c*N+e]) tail_ok = 1'b0;
      end
      if (en_queued[e] && !ch_head_valid[chain_e]) tail_ok = 1'b0;
      if (en_queued[e] && (en_tail[e] != (tail_c == e[IW-1:0]))) tail_ok = 1'b0;

      // a queued entry that is not the tail links to the next younger entry of its chain
      if (en_queued[e] && (tail_c != e[IW-1:0])) begin
        if (!en_queued[next_e] || (en_chain[next_e*IW+:IW] != chain_e)
            || !prior_reg[next_e*N+e]) begin
          link_ok = 1'b0;
        end
        for (g = 0; g < N; g = g + 1) begin
          if (en_queued[g] && (en_chain[g*IW+:IW] == chain_e) && prior_reg[g*N+e]
              && prior_reg[next_e*N+g]) begin
            link_ok = 1'b0;
          end
        end
      end

      // the head of a chain is its oldest queued entry, and there is only one
      for (f = 0; f < N; f = f + 1) begin
        if (en_head[e] && en_queued[f] && (f != e) && (en_chain[f*IW+:IW] == chain_e)
            && !prior_reg[f*N+e]) begin
          head_ok = 1'b0;
        end
      end

      // no older entry of the same line is still waiting
      for (f = 0; f < N; f = f + 1) begin
        if (pick_valid && (pick_entry == e[IW-1:0]) && waiting_reg[f] && (f != e)
            && (line_reg[f*LW+:LW] == line_reg[e*LW+:LW]) && prior_reg[e*N+f]) begin
          order_ok = 1'b0;
        end
      end
    end

    for (a = 0; a < N; a = a + 1) begin
      // one chain per line
      for (b = a + 1; b < N; b = b + 1) begin
        if (ch_valid[a] && ch_valid[b] && (ch_line[a*LW+:LW] == ch_line[b*LW+:LW])) begin
          cam_ok = 1'b0;
        end
      end

      // counts and the head flag agree with the entries
      queued_count = {CNT_W{1'b0}};
      live_count = {CNT_W{1'b0}};
      found = 1'b0;
      for (e = 0; e < N; e = e + 1) begin
        if (en_chain[e*IW+:IW] == a[IW-1:0]) begin
          if (en_queued[e]) queued_count = queued_count + 1'b1;
          if (en_valid[e]) live_count = live_count + 1'b1;
          if (en_head[e]) found = 1'b1;
        end
      end
      if (ch_valid[a]) begin
        if (ch_queued[a*CNT_W+:CNT_W] != queued_count) count_ok = 1'b0;
        if (ch_live[a*CNT_W+:CNT_W] != live_count) count_ok = 1'b0;
        if (ch_head_valid[a] != found) head_ok = 1'b0;
        if (ch_head_valid[a] != (queued_count != {CNT_W{1'b0}})) head_ok = 1'b0;
      end
    end

    // lookup carried into I2, allocation in I3
    if (i2_valid && (i2_line[LW-1:LINE_SEL_W] != {(LW - LINE_SEL_W) {1'b0}})) lookup_ok = 1'b0;
    if (i2_valid && i2_hit && ch_valid[i2_chain] && (ch_line[i2_chain*LW+:LW] != i2_line)) begin
      lookup_ok = 1'b0;
    end
    for (a = 0; a < N; a = a + 1) begin
      if (i2_valid && !(i2_hit && ch_valid[i2_chain]) && ch_valid[a]
          && (ch_line[a*LW+:LW] == i2_line)) begin
        lookup_ok = 1'b0;
      end
    end
    if (i2_valid != i2_look_reg) lookup_ok = 1'b0;
    if (al_valid) begin
      if (i3_line[LW-1:LINE_SEL_W] != {(LW - LINE_SEL_W) {1'b0}}) i3_ok = 1'b0;
      if (en_valid[alloc_entry]) i3_ok = 1'b0;
      if (!i3_start && (!ch_valid[i3_chain] || (ch_line[i3_chain*LW+:LW] != i3_line))) begin
        i3_ok = 1'b0;
      end
      if (i3_start && ch_valid[i3_chain]) i3_ok = 1'b0;
      for (a = 0; a < N; a = a + 1) begin
        if (i3_start && ch_valid[a] && (ch_line[a*LW+:LW] == i3_line)) i3_ok = 1'b0;
      end
    end

    // room flags and picks
    free_entries = {CNT_W{1'b0}};
    free_chains  = {CNT_W{1'b0}};
    for (a = 0; a < N; a = a + 1) begin
      if (!en_valid[a]) free_entries = free_entries + 1'b1;
      if (!ch_valid[a]) free_chains = free_chains + 1'b1;
    end
    if (alloc_ok != ((free_entries != 0) && (free_chains != 0))) room_ok = 1'b0;
    if (alloc_two_ok != ((free_entries > 1) && (free_chains > 1))) room_ok = 1'b0;
    if (alloc_ok && (en_valid[alloc_entry] || ch_valid[chain_pick])) room_ok = 1'b0;

    // the miss shown now still needs a line, and it is new unless it was shown before
    if (tr_miss_valid && !(ch_valid[miss_chain] && (ch_state[2*miss_chain+:2] == 2'd3)
                           && (ch_live[miss_chain*CNT_W+:CNT_W] != {CNT_W{1'b0}}))) begin
      shown_ok = 1'b0;
    end
    if (tr_miss_new != (tr_miss_valid && !(miss_last_valid && (miss_last_chain == miss_chain)))) begin
      shown_ok = 1'b0;
    end

    // the acknowledge names the miss shown before it, which still needs a line
    if (ack_ok_reg && !(miss_last_valid && ch_valid[miss_last_chain]
                        && (ch_state[2*miss_last_chain+:2] == 2'd3))) begin
      shown_ok = 1'b0;
    end

    // and both still have a queued head, so neither chain can end before the acknowledge
    if (tr_miss_valid && !ch_head_valid[miss_chain]) shown_ok = 1'b0;
    if (ack_ok_reg && !ch_head_valid[miss_last_chain]) shown_ok = 1'b0;
    if (ca_miss_ack && !(miss_last_valid && ch_valid[miss_last_chain]
                         && (ch_state[2*miss_last_chain+:2] == 2'd3))) begin
      miss_ok = 1'b0;
    end

    // only a queued chain head issues
    if (pick_valid && !(en_valid[pick_entry] && en_head[pick_entry] && en_queued[pick_entry])) begin
      pick_ok = 1'b0;
    end

    // an entry is released once, by exactly one path
    if (tret_free && (!en_valid[tr_tret_entry] || freed_reg[tr_tret_entry]
                      || issued_reg[tr_tret_entry])) begin
      release_ok = 1'b0;
    end
    if (rs_free_valid && freed_reg[rs_free_entry]) release_ok = 1'b0;

    // a chain that waits for its fill is never released, even with no entry left
    for (a = 0; a < N; a = a + 1) begin
      if (end_pick[a] && ch_valid[a] && (ch_state[2*a+:2] == 2'd1)) fill_kept_ok = 1'b0;
    end

    // an outstanding acquire has the chain of its line waiting on its way
    for (p = 0; p < NUM_LINE; p = p + 1) begin
      found = 1'b0;
      for (a = 0; a < N; a = a + 1) begin
        if (ch_valid[a] && (ch_line[a*LW+:LINE_SEL_W] == p[LINE_SEL_W-1:0]) && (ch_state[2*a+:2] == 2'd1)
            && ch_has_way[a] && (ch_set[a*SW+:SW] == pend_set_reg[p*SW+:SW])
            && (ch_way[a*WW+:WW] == pend_way_reg[p*WW+:WW])) begin
          found = 1'b1;
        end
      end
      if (pend_reg[p] && !found) pend_chain_ok = 1'b0;
    end

    // no chain starts from the record of a PEND way, so its state is never read
    if (al_valid && i3_start && ca_lk_hit && ca_lk_pend) pend_start_ok = 1'b0;
  end

  // CHAIN END WAIT
  // A chain passed over p cycles in a row lies d slots after the last ended one, counted
  // upwards with wrap, and p + d never exceeds N - 1. Every pass moves the last end towards
  // the chain, so the bound of p holds by induction.
  wire [N-1:0] end_candidate = u_dut.u_chain.u_end.end_candidate;
  wire [IW-1:0] end_last = u_dut.u_chain.u_end.end_last_reg;
  reg [N*IW-1:0] passed_reg;

  always @(posedge clk) begin : end_wait_count
    integer chain;
    for (chain = 0; chain < N; chain = chain + 1) begin
      if (!rst_n || !end_candidate[chain] || end_pick[chain]) begin
        passed_reg[chain*IW+:IW] <= {IW{1'b0}};
      end else begin
        passed_reg[chain*IW+:IW] <= passed_reg[chain*IW+:IW] + 1'b1;
      end
    end
  end

  reg end_wait_ok;
  reg end_order_ok;
  reg end_wrap;
  reg [IW-1:0] end_distance;

  always @(*) begin : end_wait_check
    integer chain;
    end_wait_ok   = 1'b1;
    end_order_ok  = 1'b1;
    end_wrap      = 1'b0;
    end_distance  = {IW{1'b0}};
    for (chain = 0; chain < N; chain = chain + 1) begin
      end_distance = chain[IW-1:0] - end_last - 1'b1;
      if ((passed_reg[chain*IW+:IW] != {IW{1'b0}})
          && ({1'b0, passed_reg[chain*IW+:IW]} + {1'b0, end_distance} > N - 1)) begin
        end_order_ok = 1'b0;
      end
      if (end_candidate[chain] && !end_pick[chain] && (passed_reg[chain*IW+:IW] >= N - 1)) begin
        end_wait_ok = 1'b0;
      end
      if (end_pick[chain] && (chain[IW-1:0] <= end_last)
          && ((end_candidate & ~end_pick) != {N{1'b0}})) begin
        end_wrap = 1'b1;
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (started && rst_n) begin
      a_end_wait_order : assert (end_order_ok);
      a_end_wait_bounded : assert (end_wait_ok);
      a_line_order : assert (order_ok);
      a_head_issue : assert (pick_ok);
      a_release_once : assert (release_ok);
      a_one_chain_per_line : assert (cam_ok);
      a_entry_flags : assert (entry_ok);
      a_entry_on_line_chain : assert (line_ok);
      a_chain_head : assert (head_ok);
      a_chain_tail : assert (tail_ok);
      a_chain_links : assert (link_ok);
      a_chain_counts : assert (count_ok);
      a_lookup_chain_live : assert (lookup_ok);
      a_join_live_chain : assert (i3_ok);
      a_room_flags : assert (room_ok);
      a_miss_ack_needs_line : assert (miss_ok);
      a_miss_shown : assert (shown_ok);
      a_prior_order : assert (prior_ok);
      a_age_order : assert (age_ok);
      a_fill_chain_kept : assert (fill_kept_ok);
      a_pend_way_has_chain : assert (pend_chain_ok);
      a_no_start_on_pend_way : assert (pend_start_ok);
    end
  end

  // REACHABILITY
  // A request that joins the chain started by the request one cycle ahead, an acknowledged
  // miss, an issue with a younger entry of its line waiting behind it, a timeout that
  // removes a waiting entry, a request that joins on a PEND way, and an end pick that wraps
  // past the last ended chain while another chain waits.
  reg start_before_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      start_before_reg <= 1'b0;
    end else begin
      start_before_reg <= al_valid && i3_start;
    end
  end

  reg behind_waits;
  always @(*) begin
    behind_waits = 1'b0;
    for (e = 0; e < N; e = e + 1) begin
      if (pick_valid && waiting_reg[e] && (pick_entry != e[IW-1:0])
          && (line_reg[e*LW+:LW] == line_reg[pick_entry*LW+:LW])) begin
        behind_waits = 1'b1;
      end
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      c_issue_with_younger_waiting : cover (behind_waits);
      c_timeout_removal : cover (removed_next != {N{1'b0}});
      c_tracker_full : cover (en_valid == {N{1'b1}});
      c_miss_acknowledged : cover (ca_miss_ack);
      c_join_behind_start : cover (al_valid && !i3_start && start_before_reg);
      c_join_on_pend_way : cover (al_valid && !i3_start && ca_lk_hit && ca_lk_pend);
      c_end_wrap : cover (end_wrap);
    end
  end

endmodule
