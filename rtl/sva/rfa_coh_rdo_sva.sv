// Assertions for rfa_coh_rdo.
module rfa_coh_rdo_sva #(
    parameter integer NUM_MB        = 16,
    parameter integer MB_INDEX_W    = 4,
    parameter integer NUM_SNP_SLOT  = 4,
    parameter integer SNP_SLOT_W    = 2,
    parameter integer ORDER_COUNT_W = 5,
    parameter integer WB_AHEAD      = 5    // writebacks taken and not started, less one
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [           NUM_MB-1:0] wb_rdo_req,
    input wire [     NUM_SNP_SLOT-1:0] snp_rdo_req,
    input wire                         wb_rdo_room,
    input wire                         rdo_valid_reg,
    input wire                         rdo_load_snp,
    input wire                         rdo_load_wb,
    input wire                         rdo_load_alloc,
    input wire [       MB_INDEX_W-1:0] rdo_wb_slot,
    input wire [       SNP_SLOT_W-1:0] rdo_snp_slot,
    input wire                         rdo_wb_due,
    input wire [NUM_MB*MB_INDEX_W-1:0] order_reg,
    input wire [    ORDER_COUNT_W-1:0] order_count_reg
);

  localparam integer SNP_AHEAD = 2 * NUM_SNP_SLOT - 1;

  // QUEUE CONTENTS
  // Exactly the slots that asked and were not yet loaded are queued, each once.
  reg [NUM_MB-1:0] queued;
  reg              twice;

  always @(*) begin : p_queued
    integer e;
    integer m;
    queued = '0;
    twice  = 1'b0;
    for (e = 0; e < NUM_MB; e = e + 1) begin
      if (e < order_count_reg) begin
        for (m = 0; m < NUM_MB; m = m + 1) begin
          if (order_reg[MB_INDEX_W*e+:MB_INDEX_W] == m[MB_INDEX_W-1:0]) begin
            twice     = twice | queued[m];
            queued[m] = 1'b1;
          end
        end
      end
    end
  end

  a_order_matches_requests :
  assert property (@(posedge clk) disable iff (!rst_n) (queued == wb_rdo_req) && !twice);

  a_load_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rdo_load_snp, rdo_load_wb, rdo_load_alloc}
  ) && !(rdo_valid_reg && (rdo_load_snp || rdo_load_wb || rdo_load_alloc)));

  // WRITEBACK TURN
  a_wb_rdo_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdo_wb_due |-> !rdo_load_snp && ((rdo_valid_reg || !wb_rdo_room) || rdo_load_wb));

  // READ-OUTS LOADED AHEAD OF A WAITING ONE
  genvar g;
  generate
    for (g = 0; g < NUM_MB; g = g + 1) begin : g_wb_ahead
      int ahead;

      always @(posedge clk) begin
        if (!rst_n || !wb_rdo_req[g]) begin
          ahead <= 0;
        end else if (rdo_load_wb && (rdo_wb_slot != g)) begin
          ahead <= ahead + 1;
        end
      end

      a_wb_rdo_ahead :
      assert property (@(posedge clk) disable iff (!rst_n) ahead <= WB_AHEAD);
    end

    for (g = 0; g < NUM_SNP_SLOT; g = g + 1) begin : g_snp_ahead
      int ahead;

      always @(posedge clk) begin
        if (!rst_n || !snp_rdo_req[g]) begin
          ahead <= 0;
        end else if (rdo_load_wb || rdo_load_alloc || (rdo_load_snp && (rdo_snp_slot != g))) begin
          ahead <= ahead + 1;
        end
      end

      a_snp_rdo_ahead :
      assert property (@(posedge clk) disable iff (!rst_n) ahead <= SNP_AHEAD);
    end
  endgenerate

  // CORNERS
  c_wb_rdo_due_load :
  cover property (@(posedge clk) disable iff (!rst_n) rdo_wb_due && rdo_load_wb);

  c_two_queued_at_once :
  cover property (@(posedge clk) disable iff (!rst_n) (order_count_reg - $past(
      order_count_reg
  )) == 2);

endmodule

bind rfa_coh_rdo rfa_coh_rdo_sva #(
    .NUM_MB       (NUM_MB),
    .MB_INDEX_W   (MB_INDEX_W),
    .NUM_SNP_SLOT (NUM_SNP_SLOT),
    .SNP_SLOT_W   (SNP_SLOT_W),
    .ORDER_COUNT_W(ORDER_COUNT_W),
    .WB_AHEAD     ((NUM_MB > 6) ? 5 : NUM_MB - 1)
) u_rfa_coh_rdo_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .wb_rdo_req     (wb_rdo_req),
    .snp_rdo_req    (snp_rdo_req),
    .wb_rdo_room    (wb_rdo_room),
    .rdo_valid_reg  (rdo_valid_reg),
    .rdo_load_snp   (rdo_load_snp),
    .rdo_load_wb    (rdo_load_wb),
    .rdo_load_alloc (rdo_load_alloc),
    .rdo_wb_slot    (rdo_wb_slot),
    .rdo_snp_slot   (rdo_snp_slot),
    .rdo_wb_due     (rdo_wb_due),
    .order_reg      (order_reg),
    .order_count_reg(order_count_reg)
);
