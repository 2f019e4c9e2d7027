// =============================================================================
// fhc_bfp_bank.sv : BFP mantissas at all four widths
// =============================================================================

module fhc_bfp_bank
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG   = FHC_CFG_DEFAULT,
    parameter type      in_t  = fhc_exp_beat_t,
    parameter type      out_t = fhc_bfp_beat_t
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input in_t  in_beat,

    output logic out_valid,
    output out_t out_beat,

    output logic busy
);

  // verilog_format: off
  localparam int unsigned SLOT_BFP8  = 0;
  localparam int unsigned SLOT_BFP9  = 1;
  localparam int unsigned SLOT_BFP12 = 2;
  localparam int unsigned SLOT_BFP14 = 3;
  localparam int unsigned MAX_EXP    = 9;
  // verilog_format: on

  // ===========================================================================
  // Valid and context delay
  // ===========================================================================

  logic [ENC_LATENCY-1:0] valid_pipe;
  in_t                    ctx_pipe   [ENC_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[ENC_LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    ctx_pipe[0] <= in_beat;
    for (int unsigned stage = 1; stage < ENC_LATENCY; stage++) begin
      ctx_pipe[stage] <= ctx_pipe[stage-1];
    end
  end

  assign out_valid    = valid_pipe[ENC_LATENCY-1];
  assign out_beat.ctx = ctx_pipe[ENC_LATENCY-1];
  assign busy         = |valid_pipe;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  for (genvar lane = 0; lane < BEAT_COMPS; lane++) begin : g_lane
    fhc_bfp_lane #(
        .CFG  (CFG),
        .WIDTH(fhc_bfp_width(SLOT_BFP8))
    ) u_lane8 (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(in_valid),
        .in_comp (in_beat.beat.comps[lane]),
        .in_exp  (in_beat.bfp_exp[SLOT_BFP8]),
        .out_mant(out_beat.mant8[lane])
    );

    fhc_bfp_lane #(
        .CFG  (CFG),
        .WIDTH(fhc_bfp_width(SLOT_BFP9))
    ) u_lane9 (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(in_valid),
        .in_comp (in_beat.beat.comps[lane]),
        .in_exp  (in_beat.bfp_exp[SLOT_BFP9]),
        .out_mant(out_beat.mant9[lane])
    );

    fhc_bfp_lane #(
        .CFG  (CFG),
        .WIDTH(fhc_bfp_width(SLOT_BFP12))
    ) u_lane12 (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(in_valid),
        .in_comp (in_beat.beat.comps[lane]),
        .in_exp  (in_beat.bfp_exp[SLOT_BFP12]),
        .out_mant(out_beat.mant12[lane])
    );

    fhc_bfp_lane #(
        .CFG  (CFG),
        .WIDTH(fhc_bfp_width(SLOT_BFP14))
    ) u_lane14 (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(in_valid),
        .in_comp (in_beat.beat.comps[lane]),
        .in_exp  (in_beat.bfp_exp[SLOT_BFP14]),
        .out_mant(out_beat.mant14[lane])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (ENC_LATENCY != 3) begin : g_latency_check
    $error("lanes take 3 cycles, ENC_LATENCY is %0d", ENC_LATENCY);
  end

  a_out_delay :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##ENC_LATENCY out_valid)
  else $error("output valid not %0d cycles after input", ENC_LATENCY);

  a_out_source :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, ENC_LATENCY))
  else $error("output valid without an input %0d cycles earlier", ENC_LATENCY);

  a_in_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_beat.beat.beat_b |=> in_valid && in_beat.beat.beat_b)
  else $error("input beat A not followed by beat B");

  for (genvar slot = 0; slot < NUM_BFP; slot++) begin : g_exp_check
    a_exp_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_beat.bfp_exp[slot] <= EXP_W'(MAX_EXP))
    else $error("exponent %0d out of range", in_beat.bfp_exp[slot]);
  end
`endif

endmodule
