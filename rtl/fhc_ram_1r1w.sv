// =============================================================================
// fhc_ram_1r1w.sv : one-read one-write RAM with registered read
// =============================================================================

module fhc_ram_1r1w #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,

    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef FHC_RAM_MACROS

  // ===========================================================================
  // Register-file macros
  // ===========================================================================

  localparam int unsigned MACRO_DEPTH = DEPTH == 128 ? 128 : 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned COLUMNS     = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_W    = COLUMNS * MACRO_WIDTH;

  // One of the two column loops below is empty. The 64-word loop keeps its
  // own scope names, so the 64-word builds elaborate as before.
  localparam int unsigned COLUMNS_64  = MACRO_DEPTH == 64 ? COLUMNS : 0;
  localparam int unsigned COLUMNS_128 = MACRO_DEPTH == 128 ? COLUMNS : 0;

  // The last column's padding bits are written as zero and never read
  logic [PADDED_W-1:0] wr_padded;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED_W-1:0] rd_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_padded = PADDED_W'(wr_data);
  assign rd_data   = rd_padded[WIDTH-1:0];

  for (genvar column = 0; column < COLUMNS_64; column++) begin : g_column
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
        .wmask_in ({MACRO_WIDTH{1'b1}})
    );
  end

  for (genvar column = 0; column < COLUMNS_128; column++) begin : g_column_128
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
        .wmask_in ({MACRO_WIDTH{1'b1}})
    );
  end

`else

  // ===========================================================================
  // Behavioural model
  // ===========================================================================

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // Read data holds while rd_en is low
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Checks start at the first reset, because a simulator may clock the
  // random start state before it.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("RAM write address out of range");

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("RAM read address out of range");

`ifdef FHC_RAM_MACROS
  initial begin
    assert (DEPTH == 64 || DEPTH == 128)
    else $fatal(1, "register-file macros hold 64 or 128 words");
  end
`endif

  a_rd_wr_collide :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !(rd_en && wr_en && rd_addr == wr_addr))
  else $error("RAM read and write of one address in one cycle");
`endif

endmodule
