// =============================================================================
// fhc_modcomp_lane.sv : one component's constellation index and check
// =============================================================================

module fhc_modcomp_lane
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG = FHC_CFG_DEFAULT
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic signed [   COMP_W-1:0] comp,
    input  logic        [  RECIP_W-1:0] recip,
    input  logic        [   STEP_W-1:0] step,
    input  logic        [    QAM_W-1:0] qam_bits,
    output logic        [MOD_IDX_W-1:0] index,
    output logic                        accept
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned PRODUCT_W = COMP_W + RECIP_W + 1;
  localparam int unsigned QUOTIENT_W = PRODUCT_W - RECIP_FRAC_W;
  localparam int unsigned LEVEL_W = MOD_IDX_W + 1;
  localparam int unsigned BACK_W = LEVEL_W + STEP_W + 1;
  localparam int unsigned QAM_MIN = 1;
  localparam int unsigned QAM_MAX = MOD_IDX_W;

  localparam int unsigned KEPT_W = QUOTIENT_W + 1;
  localparam int unsigned RECIP_SPLIT = 9;
  localparam int unsigned PARTIAL_W = COMP_W + RECIP_SPLIT + 1;

  // ===========================================================================
  // Stage 1: partial products with the reciprocal
  // ===========================================================================

  // The multiply is split in two halves of the reciprocal, summed in stage 2,
  // because one 16x17 multiply behind the reciprocal's fan-out misses the clock.
  logic signed [PARTIAL_W-1:0] partial_low;
  logic signed [PARTIAL_W-1:0] partial_high;
  logic signed [PARTIAL_W-1:0] partial_low_s1;
  logic signed [PARTIAL_W-1:0] partial_high_s1;
  logic signed [   COMP_W-1:0] comp_s1;
  logic        [   STEP_W-1:0] step_s1;
  logic        [    QAM_W-1:0] qam_s1;

  assign partial_low  = comp * $signed({1'b0, recip[RECIP_SPLIT-1:0]});
  assign partial_high = comp * $signed({1'b0, recip[RECIP_W-1:RECIP_SPLIT]});

  always_ff @(posedge clk) begin
    partial_low_s1  <= partial_low;
    partial_high_s1 <= partial_high;
    comp_s1         <= comp;
    step_s1         <= step;
    qam_s1          <= qam_bits;
  end

  // ===========================================================================
  // Stage 2: sum, round, range, index
  // ===========================================================================

  logic signed [       PRODUCT_W-1:0] product;
  logic signed [          KEPT_W-1:0] kept;
  logic        [PRODUCT_W-KEPT_W-1:0] unused_fraction;
  logic signed [      QUOTIENT_W-1:0] quotient;
  logic                               qam_ok;
  logic                               in_range;
  logic        [       MOD_IDX_W-1:0] level_index;

  assign product = (PRODUCT_W'(partial_high_s1) <<< RECIP_SPLIT) + PRODUCT_W'(partial_low_s1);
  assign {kept, unused_fraction} = product;

  // Adding one half before the shift is the same as adding the bit below it
  assign quotient = kept[KEPT_W-1:1] + QUOTIENT_W'(kept[0]);
  assign qam_ok = qam_s1 >= QAM_W'(QAM_MIN) && qam_s1 <= QAM_W'(QAM_MAX);

  // An odd quotient within 2^k - 1 is exactly one that fits k + 1 signed bits
  always_comb begin
    in_range = 1'b1;
    for (int bit_index = QAM_MIN; bit_index < QUOTIENT_W - 1; bit_index++) begin
      if (bit_index >= int'(qam_s1) && quotient[bit_index] != quotient[QUOTIENT_W-1]) begin
        in_range = 1'b0;
      end
    end
  end

  // Adding 2^k - 1 and halving an odd quotient inverts bit k of it
  always_comb begin
    level_index = '0;
    for (int bit_index = 0; bit_index < MOD_IDX_W; bit_index++) begin
      if (bit_index < int'(qam_s1)) begin
        level_index[bit_index] = quotient[bit_index+1] ^ (bit_index == int'(qam_s1) - 1);
      end
    end
  end

  logic signed [  LEVEL_W-1:0] level_s2;
  logic                        coarse_ok_s2;
  logic        [MOD_IDX_W-1:0] index_s2;
  logic signed [   COMP_W-1:0] comp_s2;
  logic        [   STEP_W-1:0] step_s2;

  always_ff @(posedge clk) begin
    level_s2     <= quotient[LEVEL_W-1:0];
    coarse_ok_s2 <= qam_ok & in_range & quotient[0];
    index_s2     <= level_index;
    comp_s2      <= comp_s1;
    step_s2      <= step_s1;
  end

  // ===========================================================================
  // Stage 3: multiply back and confirm
  // ===========================================================================

  logic signed [BACK_W-1:0] back;
  logic                     exact;

  assign back   = level_s2 * $signed({1'b0, step_s2});
  assign exact  = back == BACK_W'(comp_s2);
  assign accept = coarse_ok_s2 & exact;
  assign index  = accept ? index_s2 : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Skip time 0, where one simulator evaluates assertions on random start values
  logic checks_off;

  assign checks_off = !rst_n || $time == 0;

  logic [QAM_W-1:0] qam_s2;
  int               expanded;

  always_ff @(posedge clk) begin
    qam_s2 <= qam_s1;
  end

  assign expanded = (2 * int'(index) + 1 - (1 << qam_s2)) * int'(step_s2);

  a_index_expands :
  assert property (@(posedge clk) disable iff (checks_off) accept |-> expanded == int'(comp_s2))
  else $error("modulation index does not expand to the component");

  a_index_width :
  assert property (@(posedge clk) disable iff (checks_off) accept |-> (int'(index) >> qam_s2) == 0)
  else $error("modulation index wider than k");
`endif

endmodule
