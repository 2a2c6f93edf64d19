// Assertions for the pseudo-operation choice and read-outs of rfa_cache.
`include "rfa_widths.vh"

module rfa_cache_pseudo_sva #(
    parameter integer INDEX_W = `RFA_SET_W + `RFA_WAY_W,
    parameter integer NUM_WAYS_ALL = `RFA_NUM_SET * `RFA_NUM_WAY
) (
    input wire               clk,
    input wire               rst_n,
    input wire               ca_fill_ready,
    input wire [INDEX_W-1:0] fill_index,
    input wire               co_fill_beat,
    input wire               ca_rdo_ready,
    input wire [INDEX_W-1:0] rdo_index,
    input wire               rdo_accept_valid,
    input wire               is_valid,
    input wire [INDEX_W-1:0] is_index,
    input wire [        1:0] q3_kind_reg,
    input wire [INDEX_W-1:0] q3_index_reg,
    input wire [        1:0] q4_kind_reg,
    input wire [INDEX_W-1:0] q4_index_reg,
    input wire [        1:0] q5_kind_reg,
    input wire [INDEX_W-1:0] q5_index_reg,
    input wire               write_valid,
    input wire [INDEX_W-1:0] write_index,
    input wire               write_dirty,
    input wire               write1_valid,
    input wire [INDEX_W-1:0] write1_index,
    input wire               fill_done_valid,
    input wire [INDEX_W-1:0] fill_done_index,
    input wire               ca_mb_alloc,
    input wire [INDEX_W-1:0] mb_index,
    input wire               rdo_read_valid,
    input wire [INDEX_W-1:0] rdo_read_index,
    input wire [        1:0] rdo_read_kind,
    input wire               ca_rdo_dirty
);

  localparam [1:0] PS_FILL = 2'd1;
  localparam [1:0] PS_RDO = 2'd2;
  localparam [1:0] RK_VICTIM = 2'd0;

  // ONE TAKE PER REQUEST
  // The choice is registered a cycle ahead of the take, so a request taken in one cycle
  // must not be taken again in the next.
  a_rdo_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) ca_rdo_ready |=> !(ca_rdo_ready && $stable(
      rdo_index
  )));

  a_fill_beat_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) ca_fill_ready |=> !(ca_fill_ready && $stable(
      {fill_index, co_fill_beat}
  )));

  // The read-out was chosen a cycle before it is taken, so the pick of that cycle was not
  // in its in-flight check. That pick can never name the read-out's way.
  a_no_pick_on_rdo_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdo_accept_valid |-> !(is_valid && (is_index == rdo_index)));

  // FILL AFTER THE VICTIM READ
  // A fill writes its way only after a read-out of that way taken earlier has read it.
  a_fill_after_victim_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (q5_kind_reg == PS_FILL) |-> !((q4_kind_reg == PS_RDO) && (q4_index_reg == q5_index_reg))
      && !((q3_kind_reg == PS_RDO) && (q3_index_reg == q5_index_reg)));

  // READ-OUT DIRTY FLAG
  // A line that an atomic wrote with status OK since its fill is read out dirty. The flag
  // of a victim read-out belongs to the line that the acknowledge replaced.
  logic [NUM_WAYS_ALL-1:0] written_reg;
  logic [NUM_WAYS_ALL-1:0] victim_written_reg;
  logic                    read_expect_dirty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= '0;
      victim_written_reg <= '0;
    end else begin
      if (ca_mb_alloc) begin
        victim_written_reg[mb_index] <= written_reg[mb_index];
        written_reg[mb_index] <= 1'b0;
      end
      if (fill_done_valid) written_reg[fill_done_index] <= 1'b0;
      if (write_valid && write_dirty) written_reg[write_index] <= 1'b1;
      if (write1_valid && write_dirty) written_reg[write1_index] <= 1'b1;
    end
  end

  assign read_expect_dirty = (rdo_read_kind == RK_VICTIM) ? victim_written_reg[rdo_read_index]
      : written_reg[rdo_read_index];

  a_rdo_dirty_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdo_read_valid && read_expect_dirty |-> ##3 ca_rdo_dirty);

  // CORNERS
  c_fill_beat1_next :
  cover property (@(posedge clk) disable iff (!rst_n) ca_fill_ready && !co_fill_beat ##1 ca_fill_ready);

  c_dirty_read_out :
  cover property (@(posedge clk) disable iff (!rst_n) rdo_read_valid && read_expect_dirty);

endmodule

bind rfa_cache rfa_cache_pseudo_sva u_rfa_cache_pseudo_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .ca_fill_ready   (ca_fill_ready),
    .fill_index      (fill_index),
    .co_fill_beat    (co_fill_beat),
    .ca_rdo_ready    (ca_rdo_ready),
    .rdo_index       (rdo_index),
    .rdo_accept_valid(rdo_accept_valid),
    .is_valid        (is_valid),
    .is_index        ({is_set, is_way}),
    .q3_kind_reg     (u_pseudo.q3_kind_reg),
    .q3_index_reg    (u_pseudo.q3_index_reg),
    .q4_kind_reg     (u_pseudo.q4_kind_reg),
    .q4_index_reg    (u_pseudo.q4_index_reg),
    .q5_kind_reg     (q5_kind),
    .q5_index_reg    (q5_index),
    .write_valid     (write_valid),
    .write_index     (write_index),
    .write_dirty     (write_dirty),
    .write1_valid    (write1_valid),
    .write1_index    (write1_index),
    .fill_done_valid (fill_done_valid),
    .fill_done_index (fill_done_index),
    .ca_mb_alloc     (ca_mb_alloc),
    .mb_index        ({ca_mb_set, ca_mb_way}),
    .rdo_read_valid  (rdo_read_valid),
    .rdo_read_index  (rdo_read_index),
    .rdo_read_kind   (rdo_read_kind),
    .ca_rdo_dirty    (ca_rdo_dirty)
);
