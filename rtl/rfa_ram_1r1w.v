// RAM wrapper with one read port and one write port and a two-cycle registered read.
`include "rfa_widths.vh"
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

  reg             array_rd_valid_reg;  // pipeline valid, rewritten every cycle
  reg [WIDTH-1:0] rd_data_reg;

`ifndef SYNTHESIS
  // BEHAVIORAL ARRAY
  reg [ WIDTH-1:0] mem                                                   [0:DEPTH-1];
  reg [ WIDTH-1:0] array_rd_data_reg;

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

  // WRITE
  always @(posedge clk) begin
    if (wr_en) begin
      if (!(inj_req && (wr_addr == inj_addr))) begin
        mem[wr_addr] <= wr_data;
      end
    end
  end

  // READ
  // A read and a write of the same address in one cycle return the old word, because
  // the array is sampled before the write lands.
  always @(posedge clk) begin
    if (rd_en) begin
      array_rd_data_reg <= mem[rd_addr];
    end
  end

  wire [WIDTH-1:0] array_rd_data = array_rd_data_reg;
`else
  // MACRO ARRAY
  // An array above the flow's memory limit (SYNTH_MEMORY_MAX_BITS) is tiled from
  // fakeregfile macros, whose output register is the first read stage. The 32-row macro
  // serves shallow arrays and the 64-row one everything deeper. Smaller arrays stay in
  // flops.
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer MACRO_DEPTH = (DEPTH <= 32) ? 32 : 64;
  localparam integer MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam integer MACRO_ADDR_W = (MACRO_DEPTH == 32) ? 5 : 6;
  localparam integer ROW_COUNT = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLUMN_COUNT = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer PADDED_W = COLUMN_COUNT * MACRO_WIDTH;
  localparam integer ROW_W = (ROW_COUNT > 1) ? $clog2(ROW_COUNT) : 1;

  wire [WIDTH-1:0] array_rd_data;

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem               [0:DEPTH-1];
      reg [WIDTH-1:0] array_rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          array_rd_data_reg <= mem[rd_addr];
        end
      end

      assign array_rd_data = array_rd_data_reg;
    end else begin : g_macros
      wire [MACRO_ADDR_W-1:0] wr_macro_addr;
      wire [MACRO_ADDR_W-1:0] rd_macro_addr;
      wire [       ROW_W-1:0] wr_row;
      wire [       ROW_W-1:0] rd_row;
      wire [    PADDED_W-1:0] wr_data_padded;
      wire [    PADDED_W-1:0] row_rd_data    [0:ROW_COUNT-1];
      reg  [       ROW_W-1:0] read_row_reg;

      // ADDRESS SPLIT
      genvar bit_index;
      for (bit_index = 0; bit_index < MACRO_ADDR_W; bit_index = bit_index + 1) begin : g_addr
        if (bit_index < ADDR_W) begin : g_used
          assign wr_macro_addr[bit_index] = wr_addr[bit_index];
          assign rd_macro_addr[bit_index] = rd_addr[bit_index];
        end else begin : g_unused
          assign wr_macro_addr[bit_index] = 1'b0;
          assign rd_macro_addr[bit_index] = 1'b0;
        end
      end

      if (ROW_COUNT > 1) begin : g_rows
        assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end

      // WRITE DATA
      assign wr_data_padded[WIDTH-1:0] = wr_data;
      if (PADDED_W > WIDTH) begin : g_pad
        assign wr_data_padded[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      end

      genvar row_index;
      genvar column;
      for (row_index = 0; row_index < ROW_COUNT; row_index = row_index + 1) begin : g_row
        wire row_write = wr_en && (wr_row == row_index);
        wire row_read = rd_en && (rd_row == row_index);

        for (column = 0; column < COLUMN_COUNT; column = column + 1) begin : g_column
          if (MACRO_DEPTH == 32) begin : g_shallow
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (row_write),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_read),
                .raddr_in (rd_macro_addr),
                .rdata_out(row_rd_data[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_deep
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_write),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_read),
                .raddr_in (rd_macro_addr),
                .rdata_out(row_rd_data[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // ROW OF THE LAST READ
      always @(posedge clk) begin
        if (rd_en) begin
          read_row_reg <= rd_row;
        end
      end

      assign array_rd_data = row_rd_data[read_row_reg][WIDTH-1:0];
    end
  endgenerate
`endif

  // READ VALID
  always @(posedge clk) begin
    array_rd_valid_reg <= rd_en;
  end

  // OUTPUT STAGE
  always @(posedge clk) begin
    if (array_rd_valid_reg) begin
      rd_data_reg <= array_rd_data;
    end
  end

  assign rd_data = rd_data_reg;

endmodule
