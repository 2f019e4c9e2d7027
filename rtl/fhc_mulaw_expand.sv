// =============================================================================
// fhc_mulaw_expand.sv : mu-law lane decode, shift back and error
// =============================================================================

module fhc_mulaw_expand
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t    CFG    = FHC_CFG_DEFAULT,
    parameter int unsigned MANT_W = 4,
    parameter int unsigned CODE_W = MANT_W + 4,
    parameter int unsigned ERR_W  = 16 - MANT_W
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic        [ CODE_W-1:0] code,
    input  logic        [SHIFT_W-1:0] shift,
    input  fhc_comp_t                 comp_d1,
    output logic signed [  ERR_W-1:0] err,
    output logic                      over
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SEG_W = 3;
  localparam int unsigned STEP_LOG = 8 - MANT_W;
  localparam int unsigned MAG_W = COMP_W - 1;
  localparam int unsigned SUM_W = COMP_W;
  localparam int unsigned DIFF_W = COMP_W + 1;

  // The code saturates 2^(14-M) below 32768, the worst error of a valid code
  localparam int signed ERR_BOUND = 1 << (14 - MANT_W);

  // ===========================================================================
  // Stage 1: decode and add half of 2^s
  // ===========================================================================

  logic               sign;
  logic [  SEG_W-1:0] segment;
  logic [ MANT_W-1:0] fraction;
  logic [   MANT_W:0] level;
  logic [  MAG_W-1:0] magnitude;
  logic [  SUM_W-1:0] half;
  logic [  SUM_W-1:0] rounded_next;

  logic               sign_q;
  logic [SHIFT_W-1:0] shift_q;
  logic [  SUM_W-1:0] rounded_q;

  assign sign     = code[CODE_W-1];
  assign segment  = code[CODE_W-2-:SEG_W];
  assign fraction = code[MANT_W-1:0];
  assign level    = {segment != '0, fraction};

  always_comb begin
    magnitude = MAG_W'(level) << STEP_LOG;
    if (segment != '0) begin
      magnitude = magnitude << (segment - SEG_W'(1));
    end
  end

  assign half         = (shift == '0) ? '0 : SUM_W'(1) << (shift - SHIFT_W'(1));
  assign rounded_next = SUM_W'(magnitude) + half;

  always_ff @(posedge clk) begin
    sign_q    <= sign;
    shift_q   <= shift;
    rounded_q <= rounded_next;
  end

  // ===========================================================================
  // Stage 2: shift back, sign and error
  // ===========================================================================

  logic        [ SUM_W-1:0] restored;
  logic signed [DIFF_W-1:0] diff;
  logic                     out_of_bound;

  assign restored = rounded_q >> shift_q;
  assign diff = sign_q ? DIFF_W'(comp_d1) + $signed(
      {1'b0, restored}
  ) : DIFF_W'(comp_d1) - $signed(
      {1'b0, restored}
  );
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
    assert (ERR_W >= 16 - MANT_W)
    else $fatal(1, "error field too narrow for the bound");
  end

  a_over_zero :
  assert property (@(posedge clk) disable iff (!rst_n) settled && over |-> err == '0)
  else $error("out-of-bound error not cleared");

  a_err_bound :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !$isunknown(
      err
  ) |-> (err <= ERR_W'(ERR_BOUND)) && (err >= -ERR_W'(ERR_BOUND)))
  else $error("mu-law error outside its bound");
`endif

endmodule
