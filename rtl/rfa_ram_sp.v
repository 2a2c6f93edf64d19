// Single-port RAM wrapper with a two-cycle registered read.
module rfa_ram_sp #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 73,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1  // derived, leave at default
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  `include "rfa_defs.vh"

  // BEHAVIORAL ARRAY
  // Synthesis replaces this array and its first read stage with an ASAP7 fakeram macro of
  // matching size. The macro output register is the first stage and rdata_reg the second.
  reg [WIDTH-1:0] mem                                                        [0:DEPTH-1];
  reg [WIDTH-1:0] array_rdata_reg;
  reg             array_rvalid_reg;  // pipeline valid, rewritten every cycle
  reg [WIDTH-1:0] rdata_reg;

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
      if (en && we && (addr == inj_addr)) begin
        mem[inj_addr] <= wdata ^ inj_mask;
      end else begin
        mem[inj_addr] <= mem[inj_addr] ^ inj_mask;
      end
    end
  end
`endif

  // WRITE
  always @(posedge clk) begin
    if (en && we) begin
`ifndef SYNTHESIS
      if (!(inj_req && (addr == inj_addr))) begin
        mem[addr] <= wdata;
      end
`else
      mem[addr] <= wdata;
`endif
    end
  end

  // READ
  always @(posedge clk) begin
    if (en && !we) begin
      array_rdata_reg <= mem[addr];
    end
    array_rvalid_reg <= en && !we;
  end

  // OUTPUT STAGE
  // Holds the last read until the next read's data arrives.
  always @(posedge clk) begin
    if (array_rvalid_reg) begin
      rdata_reg <= array_rdata_reg;
    end
  end

  assign rdata = rdata_reg;

endmodule
