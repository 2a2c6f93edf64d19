// RAM wrapper with one read port and one write port and a two-cycle registered read.
module rfa_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 266,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1  // derived, leave at default
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  `include "rfa_defs.vh"

  // BEHAVIORAL ARRAY
  // Synthesis replaces this array and its first read stage with an ASAP7 fakeregfile macro
  // of matching size. The macro output register is the first stage and rd_data_reg the second.
  reg [WIDTH-1:0] mem                                                          [0:DEPTH-1];
  reg [WIDTH-1:0] array_rd_data_reg;
  reg             array_rd_valid_reg;  // pipeline valid, rewritten every cycle
  reg [WIDTH-1:0] rd_data_reg;

`ifndef SYNTHESIS
  // ERROR INJECTION
  // Written only by the testbench through VPI. The model clears them once at time zero so
  // that random initial state cannot start an injection, and never writes them again.
  reg              inj_req  /*verilator public_flat_rw @(posedge clk)*/;
  reg [ADDR_W-1:0] inj_addr  /*verilator public_flat_rw @(posedge clk)*/;
  reg [ WIDTH-1:0] inj_mask  /*verilator public_flat_rw @(posedge clk)*/;

  initial begin
    inj_req  = 1'b0;
    inj_addr = {ADDR_W{1'b0}};
    inj_mask = {WIDTH{1'b0}};
  end

  // The flip lands on the word as it stands after this edge, including a write in the
  // same cycle. The injection registers are read only inside this clocked block, since
  // the simulator evaluates them at the clock edge alone.
  always @(posedge clk) begin
    if (inj_req) begin
      if (wr_en && (wr_addr == inj_addr)) begin
        mem[inj_addr] <= wr_data ^ inj_mask;
      end else begin
        mem[inj_addr] <= mem[inj_addr] ^ inj_mask;
      end
    end
  end
`endif

  // WRITE
  always @(posedge clk) begin
    if (wr_en) begin
`ifndef SYNTHESIS
      if (!(inj_req && (wr_addr == inj_addr))) begin
        mem[wr_addr] <= wr_data;
      end
`else
      mem[wr_addr] <= wr_data;
`endif
    end
  end

  // READ
  // A read and a write of the same address in one cycle return the old word, because
  // the array is sampled before the write lands.
  always @(posedge clk) begin
    if (rd_en) begin
      array_rd_data_reg <= mem[rd_addr];
    end
    array_rd_valid_reg <= rd_en;
  end

  // OUTPUT STAGE
  always @(posedge clk) begin
    if (array_rd_valid_reg) begin
      rd_data_reg <= array_rd_data_reg;
    end
  end

  assign rd_data = rd_data_reg;

endmodule
