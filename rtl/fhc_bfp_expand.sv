// =============================================================================
// fhc_bfp_expand.sv : BFP lane re-expansion and error
// =============================================================================

module fhc_bfp_expand
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t    CFG    = FHC_CFG_DEFAULT,
    parameter int unsigned MANT_W = 8,
    parameter int unsigned ERR_W  = 10
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic        [MANT_W-1:0] mant,
    input  logic        [ EXP_W-1:0] exponent,
    input  fhc_comp_t                comp_d1,
    output logic signed [ ERR_W-1:0] err,
    output logic                     over
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SHIFT_MAX = (1 << EXP_W) - 1;
  localparam int unsigned WIDE_W = MANT_W + SHIFT_MAX;
  localparam int unsigned DIFF_W = COMP_W + 1;

  // Largest error of a canonical encoding is half an LSB at e = 9
  localparam int signed ERR_BOUND = 256;

  localparam logic signed [WIDE_W-1:0] COMP_MAX = (WIDE_W)'(32767);
  localparam logic signed [WIDE_W-1:0] COMP_MIN = -(WIDE_W)'(32768);

  // ===========================================================================
  // Stage 1: m * 2^e, saturated
  // ===========================================================================

  logic signed [WIDE_W-1:0] scaled;
  fhc_comp_t                expand_next;
  fhc_comp_t                expand_q;

  assign scaled = WIDE_W'($signed(mant)) <<< exponent;

  always_comb begin
    if (scaled > COMP_MAX) begin
      expand_next = 16'sh7FFF;
    end else if (scaled < COMP_MIN) begin
      expand_next = 16'sh8000;
    end else begin
      expand_next = scaled[COMP_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    expand_q <= expand_next;
  end

  // ===========================================================================
  // Stage 2: error and bound
  // ===========================================================================

  logic signed [DIFF_W-1:0] diff;
  logic                     out_of_bound;

  assign diff         = DIFF_W'(comp_d1) - DIFF_W'(expand_q);
  assign out_of_bound = (diff > DIFF_W'(ERR_BOUND)) || (diff < -DIFF_W'(ERR_BOUND));

  always_ff @(posedge clk) begin
    over <= out_of_bound;
    err  <= out_of_bound ? '0 : diff[ERR_W-1:0];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The datapath registers have no reset, so a random start state can hold
  // values that no input produces. The checks wait until every stage has
  // been loaded since the reset ended. The operands reach this stage by
  // different paths from the ingress, so the wait covers the whole path.
  localparam int unsigned FILL_CYCLES = 24;

  logic [FILL_CYCLES-1:0] stage_valid_q;
  logic                   settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[FILL_CYCLES-2:0], 1'b1};
    end
  end

  assign settled = stage_valid_q[FILL_CYCLES-1];

  initial begin
    assert (ERR_W >= 10)
    else $fatal(1, "error field too narrow for the bound");
  end

  a_over_zero :
  assert property (@(posedge clk) disable iff (!rst_n) settled && over |-> err == '0)
  else $error("out-of-bound error not cleared");

  a_err_bound :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !$isunknown(
      err
  ) |-> (err <= ERR_W'(ERR_BOUND)) && (err >= -ERR_W'(ERR_BOUND)))
  else $error("BFP error outside its bound");
`endif

endmodule
