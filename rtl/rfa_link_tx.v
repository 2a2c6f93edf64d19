// Credited flit sender with parity and credit SYNC for one fabric channel.
`include "rfa_widths.vh"
module rfa_link_tx #(
    parameter integer FLIT_W = `RFA_RSP_W,
    parameter integer CREDITS = 8,
    parameter integer IDLE_W = 16,
    parameter integer COUNT_W = `RFA_CNT_W,
    parameter integer SYNC_FLITS = 1,  // 0 leaves out the SYNC flits and the running count
    parameter integer SLICE_W = 32,  // link layer parity slice
    parameter integer PAR_W = (FLIT_W + SLICE_W - 1) / SLICE_W  // derived, leave at default
) (
    input wire clk,
    input wire rst_n,

    // CREDITED FLITS
    output wire              has_credit,
    input  wire              send,
    input  wire [FLIT_W-1:0] send_flit,

    // SYNC FLITS
    input  wire [ IDLE_W-1:0] cfg_sync_idle,
    output reg  [COUNT_W-1:0] sync_count,     // credited flits sent, modulo the field
    input  wire [ FLIT_W-1:0] sync_flit,

    // LINK
    output reg               m_valid,
    output reg  [FLIT_W-1:0] m_flit,
    output reg  [ PAR_W-1:0] m_par,
    input  wire              m_credit
);

  `include "rfa_defs.vh"

  localparam integer CREDIT_W = $clog2(CREDITS + 1);
  localparam [CREDIT_W-1:0] CREDIT_INIT = CREDITS[CREDIT_W-1:0];
  localparam [IDLE_W-1:0] IDLE_ONE = {{(IDLE_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  // CREDITS
  wire [CREDIT_W-1:0] credit_count;

  rfa_credit_cnt #(
      .INIT(CREDITS),
      .MAX (CREDITS)
  ) u_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .credit    (m_credit),
      .send      (send),
      .has_credit(has_credit),
      .count     (credit_count)
  );

  // SYNC TIMER
  // A SYNC goes out after cfg_sync_idle idle cycles on the wire and then again after
  // each further cfg_sync_idle idle cycles while credits are missing.
  reg [IDLE_W-1:0] idle_reg;
  wire [IDLE_W-1:0] idle_through = m_valid ? {IDLE_W{1'b0}}
                                 : ((&idle_reg) ? idle_reg : idle_reg + IDLE_ONE);
  wire sync_due = (SYNC_FLITS != 0) && (cfg_sync_idle != {IDLE_W{1'b0}})
               && (credit_count < CREDIT_INIT)
               && (idle_through >= cfg_sync_idle);

  wire sync_send = !send && sync_due;

  // FLIT AND PARITY
  wire [FLIT_W-1:0] flit_next = send ? send_flit : sync_flit;
  wire [PAR_W-1:0] par_next;

  rfa_parity_gen #(
      .W      (FLIT_W),
      .SLICE_W(SLICE_W)
  ) u_par (
      .data(flit_next),
      .par (par_next)
  );

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid    <= 1'b0;
      idle_reg   <= {IDLE_W{1'b0}};
      sync_count <= {COUNT_W{1'b0}};
    end else begin
      m_valid  <= send || sync_send;
      idle_reg <= idle_through;
      if (send && (SYNC_FLITS != 0)) begin
        sync_count <= sync_count + COUNT_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (send || sync_send) begin
      m_flit <= flit_next;
      m_par  <= par_next;
    end
  end

endmodule
