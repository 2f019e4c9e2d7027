// =============================================================================
// fhc_inline_check.sv : inline decompressor and error budget check
// =============================================================================

module fhc_inline_check
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG     = FHC_CFG_DEFAULT,
    parameter type      bfp_t   = fhc_bfp_beat_t,
    parameter type      mulaw_t = fhc_mulaw_beat_t,
    parameter type      mod_t   = fhc_mod_beat_t,
    parameter type      res_t   = fhc_check_res_t
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   in_valid,
    input  bfp_t   bfp_beat,
    input  mulaw_t mulaw_beat,
    input  mod_t   mod_beat,
    output logic   res_valid,
    output res_t   res,
    output logic   busy
);

  // ===========================================================================
  // Stages
  // ===========================================================================

  localparam int unsigned EXPAND_STAGES = 2;
  localparam int unsigned SUM_STAGES = 5;
  localparam int unsigned COMPARE_STAGES = 2;
  localparam int unsigned BUDGET_STAGE = EXPAND_STAGES + SUM_STAGES;
  localparam int unsigned LAST_STAGE = BUDGET_STAGE + COMPARE_STAGES;

  localparam int unsigned BFP_ERR_W = 10;
  localparam int unsigned MU8_ERR_W = 12;
  localparam int unsigned MU10_ERR_W = 10;

  localparam int unsigned BFP_SUM_W = 2 * BFP_ERR_W + 3;
  localparam int unsigned MU8_SUM_W = 2 * MU8_ERR_W + 3;
  localparam int unsigned MU10_SUM_W = 2 * MU10_ERR_W + 3;

  localparam int unsigned QAM_MAX = 5;

  // ===========================================================================
  // Valid and context pipeline
  // ===========================================================================

  logic                         in_beat_b;
  logic          [LAST_STAGE:1] beat_valid_q;
  logic          [LAST_STAGE:1] last_valid_q;
  fhc_exp_beat_t [LAST_STAGE:1] ctx_q;

  assign in_beat_b = bfp_beat.ctx.beat.beat_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= '0;
      last_valid_q <= '0;
    end else begin
      beat_valid_q <= {beat_valid_q[LAST_STAGE-1:1], in_valid};
      last_valid_q <= {last_valid_q[LAST_STAGE-1:1], in_valid & in_beat_b};
    end
  end

  // Only beat B's context is kept, and it moves with its valid bit
  always_ff @(posedge clk) begin
    if (in_valid && in_beat_b) begin
      ctx_q[1] <= bfp_beat.ctx;
    end
    for (int stage = 2; stage <= LAST_STAGE; stage++) begin
      if (last_valid_q[stage-1]) begin
        ctx_q[stage] <= ctx_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Components
  // ===========================================================================

  fhc_comps_t comps_d1;
  fhc_comps_t comps_d2;
  logic       mod_ok_d1;
  logic       mod_ok_d2;

  always_ff @(posedge clk) begin
    comps_d1  <= bfp_beat.ctx.beat.comps;
    comps_d2  <= comps_d1;
    mod_ok_d1 <= mod_beat.ok;
    mod_ok_d2 <= mod_ok_d1;
  end

  // ===========================================================================
  // Re-expansion lanes
  // ===========================================================================

  logic [   NUM_BFP-1:0][BEAT_COMPS-1:0][BFP_ERR_W-1:0] bfp_err;
  logic [   NUM_BFP-1:0][BEAT_COMPS-1:0]                bfp_over;
  logic [BEAT_COMPS-1:0][ MU8_ERR_W-1:0]                mu8_err;
  logic [BEAT_COMPS-1:0]                                mu8_over;
  logic [BEAT_COMPS-1:0][MU10_ERR_W-1:0]                mu10_err;
  logic [BEAT_COMPS-1:0]                                mu10_over;
  logic [BEAT_COMPS-1:0]                                mod_exact;

  for (genvar lane = 0; lane < BEAT_COMPS; lane++) begin : g_lane

    fhc_bfp_expand #(
        .CFG   (CFG),
        .MANT_W(8),
        .ERR_W (BFP_ERR_W)
    ) u_bfp8 (
        .clk     (clk),
        .rst_n   (rst_n),
        .mant    (bfp_beat.mant8[lane]),
        .exponent(bfp_beat.ctx.bfp_exp[0]),
        .comp_d1 (comps_d1[lane]),
        .err     (bfp_err[0][lane]),
        .over    (bfp_over[0][lane])
    );

    fhc_bfp_expand #(
        .CFG   (CFG),
        .MANT_W(9),
        .ERR_W (BFP_ERR_W)
    ) u_bfp9 (
        .clk     (clk),
        .rst_n   (rst_n),
        .mant    (bfp_beat.mant9[lane]),
        .exponent(bfp_beat.ctx.bfp_exp[1]),
        .comp_d1 (comps_d1[lane]),
        .err     (bfp_err[1][lane]),
        .over    (bfp_over[1][lane])
    );

    fhc_bfp_expand #(
        .CFG   (CFG),
        .MANT_W(12),
        .ERR_W (BFP_ERR_W)
    ) u_bfp12 (
        .clk     (clk),
        .rst_n   (rst_n),
        .mant    (bfp_beat.mant12[lane]),
        .exponent(bfp_beat.ctx.bfp_exp[2]),
        .comp_d1 (comps_d1[lane]),
        .err     (bfp_err[2][lane]),
        .over    (bfp_over[2][lane])
    );

    fhc_bfp_expand #(
        .CFG   (CFG),
        .MANT_W(14),
        .ERR_W (BFP_ERR_W)
    ) u_bfp14 (
        .clk     (clk),
        .rst_n   (rst_n),
        .mant    (bfp_beat.mant14[lane]),
        .exponent(bfp_beat.ctx.bfp_exp[3]),
        .comp_d1 (comps_d1[lane]),
        .err     (bfp_err[3][lane]),
        .over    (bfp_over[3][lane])
    );

    fhc_mulaw_expand #(
        .CFG   (CFG),
        .MANT_W(4),
        .CODE_W(MU8_W),
        .ERR_W (MU8_ERR_W)
    ) u_mu8 (
        .clk    (clk),
        .rst_n  (rst_n),
        .code   (mulaw_beat.code8[lane]),
        .shift  (bfp_beat.ctx.mu_shift),
        .comp_d1(comps_d1[lane]),
        .err    (mu8_err[lane]),
        .over   (mu8_over[lane])
    );

    fhc_mulaw_expand #(
        .CFG   (CFG),
        .MANT_W(6),
        .CODE_W(MU10_W),
        .ERR_W (MU10_ERR_W)
    ) u_mu10 (
        .clk    (clk),
        .rst_n  (rst_n),
        .code   (mulaw_beat.code10[lane]),
        .shift  (bfp_beat.ctx.mu_shift),
        .comp_d1(comps_d1[lane]),
        .err    (mu10_err[lane]),
        .over   (mu10_over[lane])
    );

    fhc_mod_expand #(
        .CFG(CFG)
    ) u_mod (
        .clk     (clk),
        .rst_n   (rst_n),
        .index   (mod_beat.index[lane]),
        .qam_bits(bfp_beat.ctx.beat.sec.qam_bits),
        .step    (bfp_beat.ctx.beat.sec.step),
        .comp_d1 (comps_d1[lane]),
        .exact   (mod_exact[lane])
    );

  end

  // ===========================================================================
  // Energies
  // ===========================================================================

  logic [     NUM_BFP-1:0][BFP_SUM_W-1:0] bfp_energy;
  logic [     NUM_BFP-1:0]                bfp_energy_over;
  logic [   MU8_SUM_W-1:0]                mu8_energy;
  logic                                   mu8_energy_over;
  logic [  MU10_SUM_W-1:0]                mu10_energy;
  logic                                   mu10_energy_over;
  logic [SIG_ENERGY_W-1:0]                sig_energy;
  logic                                   sig_energy_over;

  for (genvar slot = 0; slot < NUM_BFP; slot++) begin : g_bfp_sum
    fhc_energy_sum #(
        .CFG  (CFG),
        .IN_W (BFP_ERR_W),
        .SUM_W(BFP_SUM_W)
    ) u_sum (
        .clk       (clk),
        .rst_n     (rst_n),
        .value     (bfp_err[slot]),
        .over      (bfp_over[slot]),
        .prb_energy(bfp_energy[slot]),
        .prb_over  (bfp_energy_over[slot])
    );
  end

  fhc_energy_sum #(
      .CFG  (CFG),
      .IN_W (MU8_ERR_W),
      .SUM_W(MU8_SUM_W)
  ) u_mu8_sum (
      .clk       (clk),
      .rst_n     (rst_n),
      .value     (mu8_err),
      .over      (mu8_over),
      .prb_energy(mu8_energy),
      .prb_over  (mu8_energy_over)
  );

  fhc_energy_sum #(
      .CFG  (CFG),
      .IN_W (MU10_ERR_W),
      .SUM_W(MU10_SUM_W)
  ) u_mu10_sum (
      .clk       (clk),
      .rst_n     (rst_n),
      .value     (mu10_err),
      .over      (mu10_over),
      .prb_energy(mu10_energy),
      .prb_over  (mu10_energy_over)
  );

  // 24 squares of at most 2^30 stay below 2^35
  fhc_energy_sum #(
      .CFG  (CFG),
      .IN_W (COMP_W),
      .SUM_W(SIG_ENERGY_W)
  ) u_sig_sum (
      .clk       (clk),
      .rst_n     (rst_n),
      .value     (comps_d2),
      .over      ('0),
      .prb_energy(sig_energy),
      .prb_over  (sig_energy_over)
  );

  // ===========================================================================
  // Budget test
  // ===========================================================================

  logic [NUM_ERR_CAND-1:0][ERR_ENERGY_W-1:0] err_energy;
  logic [NUM_ERR_CAND-1:0]                   err_over;
  logic [NUM_ERR_CAND-1:0]                   err_pass;
  logic [NUM_ERR_CAND-1:0][ERR_ENERGY_W-1:0] err_energy_out;
  logic [SIG_ENERGY_W-1:0]                   sig_energy_out;

  assign err_energy[ERR_BFP8]  = ERR_ENERGY_W'(bfp_energy[0]);
  assign err_energy[ERR_MU8]   = ERR_ENERGY_W'(mu8_energy);
  assign err_energy[ERR_BFP9]  = ERR_ENERGY_W'(bfp_energy[1]);
  assign err_energy[ERR_MU10]  = ERR_ENERGY_W'(mu10_energy);
  assign err_energy[ERR_BFP12] = ERR_ENERGY_W'(bfp_energy[2]);
  assign err_energy[ERR_BFP14] = ERR_ENERGY_W'(bfp_energy[3]);

  assign err_over[ERR_BFP8]    = bfp_energy_over[0];
  assign err_over[ERR_MU8]     = mu8_energy_over;
  assign err_over[ERR_BFP9]    = bfp_energy_over[1];
  assign err_over[ERR_MU10]    = mu10_energy_over;
  assign err_over[ERR_BFP12]   = bfp_energy_over[2];
  assign err_over[ERR_BFP14]   = bfp_energy_over[3];

  fhc_budget_compare #(
      .CFG(CFG)
  ) u_budget (
      .clk           (clk),
      .rst_n         (rst_n),
      .err_energy    (err_energy),
      .err_over      (err_over),
      .sig_energy    (sig_energy),
      .budget        (ctx_q[BUDGET_STAGE].beat.sec.budget),
      .pass          (err_pass),
      .err_energy_out(err_energy_out),
      .sig_energy_out(sig_energy_out)
  );

  // ===========================================================================
  // Modulation pass
  // ===========================================================================

  localparam int unsigned MOD_PAIR_STAGE = EXPAND_STAGES + 2;

  logic                               mod_beat_q;
  logic                               mod_prev_q;
  logic [LAST_STAGE-1:MOD_PAIR_STAGE] mod_prb_q;
  logic                               mod_enabled;
  logic                               mod_pass_q;

  always_ff @(posedge clk) begin
    mod_beat_q <= mod_ok_d2 & (&mod_exact);
    mod_prev_q <= mod_beat_q;
    mod_prb_q  <= {mod_prb_q[LAST_STAGE-2:MOD_PAIR_STAGE], mod_beat_q & mod_prev_q};
  end

  assign mod_enabled = ctx_q[LAST_STAGE-1].beat.sec.mask[CAND_MOD]
                     && (ctx_q[LAST_STAGE-1].beat.sec.qam_bits != '0)
                     && (ctx_q[LAST_STAGE-1].beat.sec.qam_bits <= QAM_W'(QAM_MAX));

  always_ff @(posedge clk) begin
    mod_pass_q <= mod_prb_q[LAST_STAGE-1] & mod_enabled;
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  always_comb begin
    res            = '0;
    res.ctx        = ctx_q[LAST_STAGE];
    res.pass       = {err_pass, mod_pass_q};
    res.sig_energy = sig_energy_out;
    res.err_energy = err_energy_out;
  end

  assign res_valid = last_valid_q[LAST_STAGE];
  assign busy      = |beat_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions' disable on reset reads to the linter as a synchronous use
  // verilator lint_off SYNCASYNCNET
  initial begin
    assert (LAST_STAGE == CHECK_LATENCY)
    else $fatal(1, "pipeline depth differs from CHECK_LATENCY");
  end

  logic in_a;
  logic in_b;

  assign in_a = in_valid && !in_beat_b;
  assign in_b = in_valid && in_beat_b;

  a_beat_b_follows :
  assert property (@(posedge clk) disable iff (!rst_n) in_a |=> in_b)
  else $error("beat A not followed by beat B");

  a_beat_a_precedes :
  assert property (@(posedge clk) disable iff (!rst_n) in_b |-> $past(in_a))
  else $error("beat B without beat A");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_b |-> ##(CHECK_LATENCY) res_valid)
  else $error("result missing CHECK_LATENCY after beat B");

  a_result_source :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> $past(in_b, CHECK_LATENCY))
  else $error("result without a beat B CHECK_LATENCY earlier");

  a_busy_in :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> busy)
  else $error("busy low behind an accepted beat");

  a_busy_out :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> busy)
  else $error("busy low with a result out");

  a_mod_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && !res.ctx.beat.sec.mask[CAND_MOD] |-> !res.pass[CAND_MOD])
  else $error("modulation passed with mask bit 0 clear");

  // The sum pipeline has no reset, so only PRB sums that reach a result count
  a_sig_no_over :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> !$past(
      sig_energy_over, COMPARE_STAGES
  ))
  else $error("signal energy flagged out of bound");
`endif

endmodule
