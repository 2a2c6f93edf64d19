// Address monitors, one per requester, and the pending wake vector.
`include "rfa_widths.vh"
module rfa_sync_mon #(
    parameter integer NUM_EVENT = `RFA_NUM_EVENT  // fixed
) (
    input wire clk,
    input wire rst_n,

    // ARM FROM MON_ARM COMPLETIONS
    input wire                  ca_mon_valid,
    input wire [`RFA_RID_W-1:0] ca_mon_rid,
    input wire [`RFA_SET_W-1:0] ca_mon_set,
    input wire [`RFA_WAY_W-1:0] ca_mon_way,

    // LINE EVENTS, [1] LOST AND [2] WRITE
    input wire [NUM_EVENT-1:0] ca_ev_valid,
    input wire [NUM_EVENT*`RFA_SET_W-1:0] ca_ev_set,
    input wire [NUM_EVENT*`RFA_WAY_W-1:0] ca_ev_way,

    // WAKE PICK
    output wire                  wake_valid,
    output wire [`RFA_RID_W-1:0] wake_rid,
    input  wire                  wake_take
);

  `include "rfa_defs.vh"

  localparam integer EV_LOST = 1;
  localparam integer EV_WRITE = 2;
  localparam integer LOC_W = RFA_SET_W + RFA_WAY_W;

  // EVENT LOCATIONS
  wire [LOC_W-1:0] lost_loc = {
    ca_ev_set[EV_LOST*RFA_SET_W+:RFA_SET_W], ca_ev_way[EV_LOST*RFA_WAY_W+:RFA_WAY_W]
  };
  wire [LOC_W-1:0] write_loc = {
    ca_ev_set[EV_WRITE*RFA_SET_W+:RFA_SET_W], ca_ev_way[EV_WRITE*RFA_WAY_W+:RFA_WAY_W]
  };
  wire [LOC_W-1:0] arm_loc = {ca_mon_set, ca_mon_way};

  // ROUND-ROBIN PICK
  reg [RFA_NUM_RID-1:0] pending_reg;
  reg [RFA_RID_W-1:0] last_rid_reg;

  function [RFA_RID_W:0] first_set;
    input [RFA_NUM_RID-1:0] vector;
    integer i;
    begin
      first_set = {1'b0, {RFA_RID_W{1'b0}}};
      for (i = RFA_NUM_RID - 1; i >= 0; i = i - 1) begin
        if (vector[i]) begin
          first_set = {1'b1, i[RFA_RID_W-1:0]};
        end
      end
    end
  endfunction

  wire [RFA_NUM_RID-1:0] above_last = {{(RFA_NUM_RID - 1) {1'b1}}, 1'b0} << last_rid_reg;
  wire [RFA_RID_W:0] pick_above = first_set(pending_reg & above_last);
  wire [RFA_RID_W:0] pick_any = first_set(pending_reg);
  wire [RFA_RID_W-1:0] pick_rid = pick_above[RFA_RID_W] ? pick_above[RFA_RID_W-1:0]
                                                         : pick_any[RFA_RID_W-1:0];

  assign wake_valid = pick_any[RFA_RID_W];
  assign wake_rid   = pick_rid;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_rid_reg <= {RFA_RID_W{1'b0}};
    end else if (wake_take) begin
      last_rid_reg <= pick_rid;
    end
  end

  // MONITOR TABLE
  // The cache orders every event in the cycle of an arm before the MON_ARM. Such an
  // event can wake the monitor being replaced but never the new one.
  reg [RFA_NUM_RID-1:0] armed_reg;
  reg [LOC_W-1:0] loc_reg[0:RFA_NUM_RID-1];

  genvar r;
  generate
    for (r = 0; r < RFA_NUM_RID; r = r + 1) begin : g_mon
      wire arm = ca_mon_valid && (ca_mon_rid == r[RFA_RID_W-1:0]);
      wire hit = (ca_ev_valid[EV_LOST] && (lost_loc == loc_reg[r]))
              || (ca_ev_valid[EV_WRITE] && (write_loc == loc_reg[r]));
      wire wake = armed_reg[r] && hit;
      wire sent = wake_take && (pick_rid == r[RFA_RID_W-1:0]);

      always @(posedge clk) begin
        if (!rst_n) begin
          armed_reg[r]   <= 1'b0;
          pending_reg[r] <= 1'b0;
        end else begin
          armed_reg[r]   <= arm || (armed_reg[r] && !hit);
          pending_reg[r] <= (pending_reg[r] && !sent) || wake;
        end
      end

      always @(posedge clk) begin
        if (arm) begin
          loc_reg[r] <= arm_loc;
        end
      end
    end
  endgenerate

  // The FILL_DONE channel does not concern monitors.
  wire unused_ok = &{1'b0, ca_ev_valid[0], ca_ev_set[RFA_SET_W-1:0], ca_ev_way[RFA_WAY_W-1:0]};

endmodule
