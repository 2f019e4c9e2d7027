// =============================================================================
// fhc_mulaw_enc.sv : 8-bit and 10-bit mu-law codes per beat
// =============================================================================

module fhc_mulaw_enc
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG   = FHC_CFG_DEFAULT,
    parameter type      in_t  = fhc_exp_beat_t,
    parameter type      out_t = fhc_mulaw_beat_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  in_t  in_beat,
    // verilator lint_on UNUSEDSIGNAL
    output logic out_valid,
    output out_t out_beat
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LANE_LATENCY = 3;
  localparam int unsigned SEG_W = 3;
  localparam int unsigned MU8_MANT_W = MU8_W - 1 - SEG_W;
  localparam int unsigned MU10_MANT_W = MU10_W - 1 - SEG_W;

  if (ENC_LATENCY != LANE_LATENCY) begin : g_latency_check
    $error("mu-law lanes take %0d cycles, ENC_LATENCY is %0d", LANE_LATENCY, ENC_LATENCY);
  end

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  logic [LANE_LATENCY-1:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LANE_LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[LANE_LATENCY-1];

  // ===========================================================================
  // Lanes
  // ===========================================================================

  for (genvar lane = 0; lane < BEAT_COMPS; lane++) begin : g_lane
    fhc_mulaw_lane #(
        .CFG   (CFG),
        .MANT_W(MU8_MANT_W)
    ) u_mu8 (
        .clk  (clk),
        .rst_n(rst_n),
        .comp (in_beat.beat.comps[lane]),
        .shift(in_beat.mu_shift),
        .code (out_beat.code8[lane])
    );

    fhc_mulaw_lane #(
        .CFG   (CFG),
        .MANT_W(MU10_MANT_W)
    ) u_mu10 (
        .clk  (clk),
        .rst_n(rst_n),
        .comp (in_beat.beat.comps[lane]),
        .shift(in_beat.mu_shift),
        .code (out_beat.code10[lane])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Skip time 0, where one simulator evaluates assertions on random start values
  logic checks_off;

  assign checks_off = !rst_n || $time == 0;

  // The exponent unit picks the shift so that no component overflows
  logic [BEAT_COMPS-1:0] shift_fits;
  logic [BEAT_COMPS-1:0] segments_close;

  for (genvar lane = 0; lane < BEAT_COMPS; lane++) begin : g_check
    logic signed [COMP_W-1:0] shifted;
    logic        [ SEG_W-1:0] segment8;
    logic        [ SEG_W-1:0] segment10;
    logic                     same_sign;

    assign shifted = in_beat.beat.comps[lane] <<< in_beat.mu_shift;
    assign shift_fits[lane] = (shifted >>> in_beat.mu_shift) == in_beat.beat.comps[lane];

    // The coarser code rounds up no earlier, so it may only be one segment ahead
    assign segment8 = out_beat.code8[lane][MU8_W-2-:SEG_W];
    assign segment10 = out_beat.code10[lane][MU10_W-2-:SEG_W];
    assign same_sign = out_beat.code8[lane][MU8_W-1] == out_beat.code10[lane][MU10_W-1];
    assign segments_close[lane] = same_sign && SEG_W'(segment8 - segment10) <= SEG_W'(1);
  end

  a_shift_fits :
  assert property (@(posedge clk) disable iff (checks_off) in_valid |-> &shift_fits)
  else $error("mu-law shift overflows a component");

  a_codes_agree :
  assert property (@(posedge clk) disable iff (checks_off) out_valid |-> &segments_close)
  else $error("8-bit and 10-bit mu-law codes disagree");

  a_latency :
  assert property (@(posedge clk) disable iff (checks_off) in_valid |-> ##LANE_LATENCY out_valid)
  else $error("mu-law output beat missing");

  a_no_extra_beat :
  assert property (@(posedge clk) disable iff (checks_off) !in_valid |-> ##LANE_LATENCY !out_valid)
  else $error("mu-law output beat without input");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
