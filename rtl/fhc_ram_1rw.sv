// =============================================================================
// fhc_ram_1rw.sv : one-port RAM with registered read
// =============================================================================

module fhc_ram_1rw #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 256,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef FHC_RAM_MACROS

  // ===========================================================================
  // One-port SRAM macros
  // ===========================================================================

  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  // The macros have no write mask, so the padding bits of the last column are
  // written as zero with every row and never read
  logic [PADDED_W-1:0] wr_padded;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED_W-1:0] rd_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_padded = PADDED_W'(wr_data);
  assign rd_data   = rd_padded[WIDTH-1:0];

  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wr_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
        .rd_out (rd_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
    );
  end

`else

  // ===========================================================================
  // Behavioural model
  // ===========================================================================

  logic [WIDTH-1:0] mem[DEPTH];

  // Read data holds while en is low and on a write, as the macro's does
  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wr_data;
      end else begin
        rd_data <= mem[addr];
      end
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

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) en |-> 32'(addr) < DEPTH)
  else $error("RAM address out of range");

  a_no_stray_write :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) we |-> en)
  else $error("RAM write enable without the port enable");

`ifdef FHC_RAM_MACROS
  initial begin
    assert (DEPTH == MACRO_DEPTH)
    else $fatal(1, "SRAM macros hold exactly 256 words");
  end
`endif
`endif

endmodule
