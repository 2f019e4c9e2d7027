// =============================================================================
// fhc_mod_expand.sv : modulation lane re-expansion and exact compare
// =============================================================================

module fhc_mod_expand
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG = FHC_CFG_DEFAULT
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic      [MOD_IDX_W-1:0] index,
    input  logic      [    QAM_W-1:0] qam_bits,
    input  logic      [   STEP_W-1:0] step,
    input  fhc_comp_t                 comp_d1,
    output logic                      exact
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LEVEL_W = MOD_IDX_W + 2;
  localparam int unsigned PRODUCT_W = LEVEL_W + STEP_W + 1;
  localparam int unsigned QAM_MAX = 5;

  // ===========================================================================
  // Stage 1: constellation level
  // ===========================================================================

  // Only the low k bits of the index reach the wire, so the rest are dropped
  logic        [MOD_IDX_W-1:0] field;
  logic        [MOD_IDX_W-1:0] field_mask;
  logic signed [  LEVEL_W-1:0] level;
  logic signed [  LEVEL_W-1:0] level_q;
  logic        [   STEP_W-1:0] step_q;
  logic                        qam_ok;

  assign qam_ok     = (qam_bits != '0) && (qam_bits <= QAM_W'(QAM_MAX));
  assign field_mask = qam_ok ? MOD_IDX_W'((1 << qam_bits) - 1) : '0;
  assign field      = index & field_mask;
  assign level      = $signed({1'b0, field, 1'b1}) - $signed({2'b0, field_mask}) - LEVEL_W'(1);

  always_ff @(posedge clk) begin
    level_q <= level;
    step_q  <= step;
  end

  // ===========================================================================
  // Stage 2: times step, compare with the component
  // ===========================================================================

  logic signed [PRODUCT_W-1:0] product;

  assign product = PRODUCT_W'(level_q) * $signed({1'b0, step_q});

  always_ff @(posedge clk) begin
    exact <= product == PRODUCT_W'(comp_d1);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    qam_ok |-> (level <= LEVEL_W'(31)) && (level >= -LEVEL_W'(31)) && level[0])
  else $error("constellation level out of range");
`endif

endmodule
