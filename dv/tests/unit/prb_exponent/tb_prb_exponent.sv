// =============================================================================
// tb_prb_exponent.sv : exponent unit and BFP bank with flat ports
// =============================================================================

module tb_prb_exponent
  import fhc_pkg::*;
#(
    parameter  fhc_cfg_t    CFG        = FHC_CFG_DEFAULT,
    localparam int unsigned BEAT_W     = $bits(fhc_beat_t),
    localparam int unsigned EXP_BEAT_W = $bits(fhc_exp_beat_t),
    localparam int unsigned BFP_BEAT_W = $bits(fhc_bfp_beat_t)
) (
    input logic clk,
    input logic rst_n,

    input logic              in_valid,
    input logic [BEAT_W-1:0] in_beat,

    output logic                  exp_valid,
    output logic [EXP_BEAT_W-1:0] exp_beat,
    output logic                  exp_busy,

    output logic                  bfp_valid,
    output logic [BFP_BEAT_W-1:0] bfp_beat,
    output logic                  bfp_busy
);

  // ===========================================================================
  // Reset from time zero
  // ===========================================================================

  // A simulator may start with the clock high and the reset released, and
  // check clocked assertions before the testbench drives anything. The units
  // are therefore held in reset from time zero until the first reset arrives.
  logic reset_seen;
  logic unit_rst_n;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign unit_rst_n = rst_n && reset_seen;

  // ===========================================================================
  // Flat ports
  // ===========================================================================

  fhc_beat_t     beat;
  fhc_exp_beat_t exp_struct;
  fhc_bfp_beat_t bfp_struct;

  assign beat     = fhc_beat_t'(in_beat);
  assign exp_beat = exp_struct;
  assign bfp_beat = bfp_struct;

  // ===========================================================================
  // Units under test
  // ===========================================================================

  fhc_prb_exponent #(
      .CFG  (CFG),
      .in_t (fhc_beat_t),
      .out_t(fhc_exp_beat_t)
  ) u_prb_exponent (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (in_valid),
      .in_beat  (beat),
      .out_valid(exp_valid),
      .out_beat (exp_struct),
      .busy     (exp_busy)
  );

  fhc_bfp_bank #(
      .CFG  (CFG),
      .in_t (fhc_exp_beat_t),
      .out_t(fhc_bfp_beat_t)
  ) u_bfp_bank (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (exp_valid),
      .in_beat  (exp_struct),
      .out_valid(bfp_valid),
      .out_beat (bfp_struct),
      .busy     (bfp_busy)
  );

endmodule
