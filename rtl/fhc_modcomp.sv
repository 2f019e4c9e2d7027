// =============================================================================
// fhc_modcomp.sv : modulation compression indices and beat check
// =============================================================================

module fhc_modcomp
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG   = FHC_CFG_DEFAULT,
    parameter type      in_t  = fhc_exp_beat_t,
    parameter type      out_t = fhc_mod_beat_t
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

  localparam int unsigned LANE_LATENCY = 2;
  localparam int unsigned QAM_MIN = 1;
  localparam int unsigned QAM_MAX = MOD_IDX_W;

  if (ENC_LATENCY != LANE_LATENCY + 1) begin : g_latency_check
    $error("modulation lanes take %0d cycles, ENC_LATENCY is %0d", LANE_LATENCY + 1, ENC_LATENCY);
  end

  // ===========================================================================
  // Valid and section checks
  // ===========================================================================

  logic                    mode_ok;
  logic [LANE_LATENCY-1:0] valid_pipe;
  logic [LANE_LATENCY-1:0] mode_pipe;

  assign mode_ok = in_beat.beat.sec.mask[CAND_MOD]
                   && in_beat.beat.sec.qam_bits >= QAM_W'(QAM_MIN)
                   && in_beat.beat.sec.qam_bits <= QAM_W'(QAM_MAX)
                   && in_beat.beat.sec.step != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      out_valid  <= 1'b0;
    end else begin
      valid_pipe <= {valid_pipe[LANE_LATENCY-2:0], in_valid};
      out_valid  <= valid_pipe[LANE_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    mode_pipe <= {mode_pipe[LANE_LATENCY-2:0], mode_ok};
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic [BEAT_COMPS-1:0]                accept;
  logic [BEAT_COMPS-1:0][MOD_IDX_W-1:0] index;

  for (genvar lane = 0; lane < BEAT_COMPS; lane++) begin : g_lane
    fhc_modcomp_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk     (clk),
        .rst_n   (rst_n),
        .comp    (in_beat.beat.comps[lane]),
        .recip   (in_beat.beat.sec.recip),
        .step    (in_beat.beat.sec.step),
        .qam_bits(in_beat.beat.sec.qam_bits),
        .index   (index[lane]),
        .accept  (accept[lane])
    );
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk) begin
    out_beat.index <= index;
    out_beat.ok    <= mode_pipe[LANE_LATENCY-1] & (&accept);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Skip time 0, where one simulator evaluates assertions on random start values
  logic checks_off;

  assign checks_off = !rst_n || $time == 0;

  a_latency :
  assert property (@(posedge clk) disable iff (checks_off) in_valid |-> ##ENC_LATENCY out_valid)
  else $error("modulation output beat missing");

  a_no_extra_beat :
  assert property (@(posedge clk) disable iff (checks_off) !in_valid |-> ##ENC_LATENCY !out_valid)
  else $error("modulation output beat without input");

  a_ok_needs_step :
  assert property (@(posedge clk) disable iff (checks_off)
    in_valid && in_beat.beat.sec.step == '0 |-> ##ENC_LATENCY !out_beat.ok)
  else $error("modulation accepted with step 0");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
