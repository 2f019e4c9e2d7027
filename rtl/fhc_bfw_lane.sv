// =============================================================================
// fhc_bfw_lane.sv : one antenna, six complex multiply-accumulators
// =============================================================================

module fhc_bfw_lane
  import fhc_bfw_pkg::*;
#(
    parameter fhc_bfw_cfg_t CFG = FHC_BFW_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic                            in_valid,
    input logic                            in_first,
    input logic                            in_last,
    input logic [ SHIFT_W-1:0]             in_shift,
    input logic [HALF_RES-1:0][CPLX_W-1:0] in_samples,
    input logic [  CPLX_W-1:0]             in_weight,

    output logic                            out_valid,
    output logic [HALF_RES-1:0][CPLX_W-1:0] out_result,
    output logic [HALF_RES-1:0]             out_sat
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned LANE_DEPTH  = 5;
  localparam int unsigned PARTS       = 2;
  localparam int unsigned RAW_W       = 2 * IQ_W;
  localparam int unsigned SHIFT_MAX   = (1 << SHIFT_W) - 1;
  localparam int unsigned STICKY_BASE = ROUND_BASE - 1;
  localparam int unsigned TOP_W       = SUM_W - STICKY_BASE;
  localparam int unsigned SPREAD_W    = TOP_W + SHIFT_MAX + 1;
  localparam int unsigned WHOLE_W     = SUM_W - ROUND_BASE;
  localparam int unsigned ROUNDED_W   = WHOLE_W + 1;
  // verilog_format: on

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  logic               combine_valid;
  logic               combine_first;
  logic               combine_last;
  logic [SHIFT_W-1:0] combine_shift;
  logic               accumulate_valid;
  logic               accumulate_first;
  logic               accumulate_last;
  logic [SHIFT_W-1:0] accumulate_shift;
  logic               scale_valid;
  logic [SHIFT_W-1:0] scale_shift;
  logic               round_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      combine_valid    <= 1'b0;
      combine_first    <= 1'b0;
      combine_last     <= 1'b0;
      accumulate_valid <= 1'b0;
      accumulate_first <= 1'b0;
      accumulate_last  <= 1'b0;
      scale_valid      <= 1'b0;
      round_valid      <= 1'b0;
      out_valid        <= 1'b0;
    end else begin
      combine_valid    <= in_valid;
      combine_first    <= in_first;
      combine_last     <= in_last;
      accumulate_valid <= combine_valid;
      accumulate_first <= combine_first;
      accumulate_last  <= combine_last;
      scale_valid      <= accumulate_valid && accumulate_last;
      round_valid      <= scale_valid;
      out_valid        <= round_valid;
    end
  end

  always_ff @(posedge clk) begin
    combine_shift    <= in_shift;
    accumulate_shift <= combine_shift;
    if (accumulate_valid && accumulate_last) begin
      scale_shift <= accumulate_shift;
    end
  end

  // ===========================================================================
  // Resource elements
  // ===========================================================================

  logic signed [IQ_W-1:0] weight_i;
  logic signed [IQ_W-1:0] weight_q;

  assign weight_i = in_weight[IQ_W-1:0];
  assign weight_q = in_weight[CPLX_W-1:IQ_W];

  for (genvar re = 0; re < HALF_RES; re++) begin : g_re

    // Multiply
    logic signed [ IQ_W-1:0] sample_i;
    logic signed [ IQ_W-1:0] sample_q;
    logic signed [RAW_W-1:0] product_ii;
    logic signed [RAW_W-1:0] product_qq;
    logic signed [RAW_W-1:0] product_iq;
    logic signed [RAW_W-1:0] product_qi;

    assign sample_i = in_samples[re][IQ_W-1:0];
    assign sample_q = in_samples[re][CPLX_W-1:IQ_W];

    always_ff @(posedge clk) begin
      product_ii <= weight_i * sample_i;
      product_qq <= weight_q * sample_q;
      product_iq <= weight_i * sample_q;
      product_qi <= weight_q * sample_i;
    end

    // Combine
    logic signed [PARTS-1:0][PRODUCT_W-1:0] product;

    always_ff @(posedge clk) begin
      product[0] <= PRODUCT_W'(product_ii) - PRODUCT_W'(product_qq);
      product[1] <= PRODUCT_W'(product_iq) + PRODUCT_W'(product_qi);
    end

    // Components, in-phase first
    for (genvar part = 0; part < PARTS; part++) begin : g_part

      // Accumulate
      logic signed [SUM_W-1:0] sum;
      logic signed [SUM_W-1:0] addend;

      assign addend = SUM_W'($signed(product[part]));

      always_ff @(posedge clk) begin
        if (accumulate_valid) begin
          sum <= accumulate_first ? addend : sum + addend;
        end
      end

      // Scale by 2^-(15 + S)
      // The low 14 bits lie below the round bit at every shift, so they go
      // straight to the sticky bit and only the top bits pass the shifter.
      logic signed [SPREAD_W-1:0] spread;
      logic signed [ WHOLE_W-1:0] whole;
      logic                       half;
      logic                       sticky;

      assign spread = $signed({sum[SUM_W-1:STICKY_BASE], (SHIFT_MAX + 1)'(0)}) >>> scale_shift;

      always_ff @(posedge clk) begin
        if (scale_valid) begin
          whole  <= spread[SPREAD_W-1-:WHOLE_W];
          half   <= spread[SHIFT_MAX+1];
          sticky <= |spread[SHIFT_MAX:0] || |sum[STICKY_BASE-1:0];
        end
      end

      // Round to nearest even and saturate
      logic signed [ROUNDED_W-1:0] rounded;
      logic                        above;
      logic                        below;
      logic                        round_up;

      assign round_up = half && (sticky || whole[0]);
      assign rounded = ROUNDED_W'(whole) + $signed(ROUNDED_W'(round_up));
      assign above = !rounded[ROUNDED_W-1] && |rounded[ROUNDED_W-2:IQ_W-1];
      assign below = rounded[ROUNDED_W-1] && !(&rounded[ROUNDED_W-2:IQ_W-1]);

      logic [IQ_W-1:0] result;

      always_ff @(posedge clk) begin
        if (round_valid) begin
          if (above) begin
            result <= {1'b0, {(IQ_W - 1) {1'b1}}};
          end else if (below) begin
            result <= {1'b1, {(IQ_W - 1) {1'b0}}};
          end else begin
            result <= rounded[IQ_W-1:0];
          end
        end
      end
    end

    // Saturation flag
    logic sat;

    always_ff @(posedge clk) begin
      if (round_valid) begin
        sat <= g_part[0].above || g_part[0].below || g_part[1].above || g_part[1].below;
      end
    end

    assign out_result[re] = {g_part[1].result, g_part[0].result};
    assign out_sat[re]    = sat;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  // Reset shadows of the step order and of the result timing
  logic                  pass_open;
  logic [LANE_DEPTH-1:0] last_shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open   <= 1'b0;
      last_shadow <= '0;
    end else begin
      if (in_valid) begin
        pass_open <= !in_last;
      end
      last_shadow <= {last_shadow[LANE_DEPTH-2:0], in_valid && in_last};
    end
  end

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    in_valid && !pass_open |-> in_first)
  else $error("lane step without a first step before it");

  a_pass_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    in_valid && in_first |-> !pass_open)
  else $error("lane pass started before the last one ended");

  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    out_valid == last_shadow[LANE_DEPTH-1])
  else $error("lane result out of step with its last step");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) out_valid |-> !$isunknown(
      out_result
  ) && !$isunknown(
      out_sat
  ))
  else $error("lane result unknown");
`endif

endmodule
