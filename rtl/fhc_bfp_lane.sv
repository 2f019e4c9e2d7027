// =============================================================================
// fhc_bfp_lane.sv : one BFP mantissa, shift and round to even
// =============================================================================

module fhc_bfp_lane
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t    CFG   = FHC_CFG_DEFAULT,
    parameter int unsigned WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                  in_valid,
    input fhc_comp_t             in_comp,
    input logic      [EXP_W-1:0] in_exp,

    output logic [WIDTH-1:0] out_mant
);

  // verilog_format: off
  localparam int unsigned LATENCY = 3;
  localparam int unsigned MAX_EXP = 9;
  localparam int unsigned FRAC_W  = MAX_EXP;
  localparam int unsigned EXT_W   = COMP_W + FRAC_W;
  localparam int unsigned SUM_W   = COMP_W + 1;

  localparam logic signed [SUM_W-1:0] MANT_LOWEST  = -(SUM_W'(1) << (WIDTH - 1));
  localparam logic signed [SUM_W-1:0] MANT_HIGHEST = (SUM_W'(1) << (WIDTH - 1)) - 1;
  // verilog_format: on

  // ===========================================================================
  // Stage 1: arithmetic shift, round and sticky bits
  // ===========================================================================

  logic signed [ EXT_W-1:0] shifted;
  logic signed [COMP_W-1:0] whole;
  logic                     half;
  logic                     sticky;

  assign shifted = $signed({in_comp, FRAC_W'(0)}) >>> in_exp;

  always_ff @(posedge clk) begin
    whole  <= shifted[EXT_W-1:FRAC_W];
    half   <= shifted[FRAC_W-1];
    sticky <= |shifted[FRAC_W-2:0];
  end

  // ===========================================================================
  // Stage 2: round half to even
  // ===========================================================================

  logic signed [SUM_W-1:0] rounded;

  always_ff @(posedge clk) begin
    rounded <= SUM_W'(whole) + SUM_W'(half && (sticky || whole[0]));
  end

  // ===========================================================================
  // Stage 3: output register
  // ===========================================================================

  always_ff @(posedge clk) begin
    out_mant <= rounded[WIDTH-1:0];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Reset shadow of the valid bit, so that checks never look before a reset
  logic [LATENCY-2:0] check_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= '0;
    end else begin
      check_valid <= {check_valid[LATENCY-3:0], in_valid};
    end
  end

  a_exp_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_exp <= EXP_W'(MAX_EXP))
  else $error("exponent %0d out of range", in_exp);

  // The exponent unit picks e so that no mantissa leaves the W-bit range
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid[LATENCY-2] |-> rounded >= MANT_LOWEST && rounded <= MANT_HIGHEST)
  else $error("mantissa %0d overflows %0d bits", rounded, WIDTH);
`endif

endmodule
