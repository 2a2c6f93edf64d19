// Single-port RAM wrapper with a two-cycle registered read.
`include "rfa_widths.vh"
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

  reg             array_rvalid_reg;  // pipeline valid, rewritten every cycle
  reg [WIDTH-1:0] rdata_reg;

`ifndef SYNTHESIS
  // BEHAVIORAL ARRAY
  reg [ WIDTH-1:0] mem                                                   [0:DEPTH-1];
  reg [ WIDTH-1:0] array_rdata_reg;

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

  // WRITE
  always @(posedge clk) begin
    if (en && we) begin
      if (!(inj_req && (addr == inj_addr))) begin
        mem[addr] <= wdata;
      end
    end
  end

  // READ
  always @(posedge clk) begin
    if (en && !we) begin
      array_rdata_reg <= mem[addr];
    end
  end

  wire [WIDTH-1:0] array_rdata = array_rdata_reg;
`else
  // MACRO ARRAY
  // An array above the flow's memory limit (SYNTH_MEMORY_MAX_BITS) is tiled from
  // fakeram7_256x32 macros, whose output register is the first read stage. Smaller arrays
  // stay in flops.
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer MACRO_DEPTH = 256;
  localparam integer MACRO_WIDTH = 32;
  localparam integer MACRO_ADDR_W = 8;
  localparam integer ROW_COUNT = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLUMN_COUNT = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer PADDED_W = COLUMN_COUNT * MACRO_WIDTH;
  localparam integer ROW_W = (ROW_COUNT > 1) ? $clog2(ROW_COUNT) : 1;

  wire [WIDTH-1:0] array_rdata;

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem             [0:DEPTH-1];
      reg [WIDTH-1:0] array_rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (en && !we) begin
          array_rdata_reg <= mem[addr];
        end
      end

      assign array_rdata = array_rdata_reg;
    end else begin : g_macros
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [       ROW_W-1:0] row;
      wire [    PADDED_W-1:0] wdata_padded;
      wire [    PADDED_W-1:0] row_rdata    [0:ROW_COUNT-1];
      reg  [       ROW_W-1:0] read_row_reg;

      // ADDRESS SPLIT
      genvar bit_index;
      for (bit_index = 0; bit_index < MACRO_ADDR_W; bit_index = bit_index + 1) begin : g_addr
        if (bit_index < ADDR_W) begin : g_used
          assign macro_addr[bit_index] = addr[bit_index];
        end else begin : g_unused
          assign macro_addr[bit_index] = 1'b0;
        end
      end

      if (ROW_COUNT > 1) begin : g_rows
        assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign row = 1'b0;
      end

      // WRITE DATA
      assign wdata_padded[WIDTH-1:0] = wdata;
      if (PADDED_W > WIDTH) begin : g_pad
        assign wdata_padded[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      end

      genvar row_index;
      genvar column;
      for (row_index = 0; row_index < ROW_COUNT; row_index = row_index + 1) begin : g_row
        wire row_enable = en && (row == row_index);

        for (column = 0; column < COLUMN_COUNT; column = column + 1) begin : g_column
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // ROW OF THE LAST READ
      always @(posedge clk) begin
        if (en && !we) begin
          read_row_reg <= row;
        end
      end

      assign array_rdata = row_rdata[read_row_reg][WIDTH-1:0];
    end
  endgenerate
`endif

  // READ VALID
  always @(posedge clk) begin
    array_rvalid_reg <= en && !we;
  end

  // OUTPUT STAGE
  // Holds the last read until the next read's data arrives.
  always @(posedge clk) begin
    if (array_rvalid_reg) begin
      rdata_reg <= array_rdata;
    end
  end

  assign rdata = rdata_reg;

endmodule
