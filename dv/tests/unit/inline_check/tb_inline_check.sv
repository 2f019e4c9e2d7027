// =============================================================================
// tb_inline_check.sv : flat-port wrapper around the inline check
// =============================================================================

module tb_inline_check
  import fhc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,

    // Beat context
    input logic [    IQ_DATA_W-1:0] comps,
    input logic                     beat_b,
    input logic                     sec_first,
    input logic                     sec_last,
    input logic [     STREAM_W-1:0] stream,
    input logic [        PRB_W-1:0] start_prb,
    input logic [        PRB_W-1:0] prb_count,
    input logic [       MASK_W-1:0] mask,
    input logic [        QAM_W-1:0] qam_bits,
    input logic [       STEP_W-1:0] step,
    input logic [      RECIP_W-1:0] recip,
    input logic [     BUDGET_W-1:0] budget,
    input logic [        SEQ_W-1:0] seq,
    input logic [NUM_BFP*EXP_W-1:0] bfp_exp,
    input logic [      SHIFT_W-1:0] mu_shift,

    // Encoded fields
    input logic [        BEAT_COMPS*8-1:0] mant8,
    input logic [        BEAT_COMPS*9-1:0] mant9,
    input logic [       BEAT_COMPS*12-1:0] mant12,
    input logic [       BEAT_COMPS*14-1:0] mant14,
    input logic [    BEAT_COMPS*MU8_W-1:0] code8,
    input logic [   BEAT_COMPS*MU10_W-1:0] code10,
    input logic [BEAT_COMPS*MOD_IDX_W-1:0] mod_index,
    input logic                            mod_ok,

    // Result
    output logic                                 res_valid,
    output logic                                 busy,
    output logic [            NUM_COMP_CAND-1:0] res_pass,
    output logic [             SIG_ENERGY_W-1:0] res_sig,
    output logic [NUM_ERR_CAND*ERR_ENERGY_W-1:0] res_err,
    output logic [                IQ_DATA_W-1:0] res_comps,
    output logic                                 res_beat_b,
    output logic                                 res_sec_first,
    output logic                                 res_sec_last,
    output logic [                 STREAM_W-1:0] res_stream,
    output logic [                    PRB_W-1:0] res_start_prb,
    output logic [                    PRB_W-1:0] res_prb_count,
    output logic [                   MASK_W-1:0] res_mask,
    output logic [                    QAM_W-1:0] res_qam_bits,
    output logic [                   STEP_W-1:0] res_step,
    output logic [                  RECIP_W-1:0] res_recip,
    output logic [                 BUDGET_W-1:0] res_budget,
    output logic [                    SEQ_W-1:0] res_seq,
    output logic [            NUM_BFP*EXP_W-1:0] res_bfp_exp,
    output logic [                  SHIFT_W-1:0] res_mu_shift
);

  // ===========================================================================
  // Struct assembly
  // ===========================================================================

  fhc_bfp_beat_t   bfp_beat;
  fhc_mulaw_beat_t mulaw_beat;
  fhc_mod_beat_t   mod_beat;
  fhc_check_res_t  res;

  always_comb begin
    bfp_beat                        = '0;
    bfp_beat.ctx.beat.comps         = comps;
    bfp_beat.ctx.beat.beat_b        = beat_b;
    bfp_beat.ctx.beat.sec_first     = sec_first;
    bfp_beat.ctx.beat.sec_last      = sec_last;
    bfp_beat.ctx.beat.sec.stream    = stream;
    bfp_beat.ctx.beat.sec.start_prb = start_prb;
    bfp_beat.ctx.beat.sec.prb_count = prb_count;
    bfp_beat.ctx.beat.sec.mask      = mask;
    bfp_beat.ctx.beat.sec.qam_bits  = qam_bits;
    bfp_beat.ctx.beat.sec.step      = step;
    bfp_beat.ctx.beat.sec.recip     = recip;
    bfp_beat.ctx.beat.sec.budget    = budget;
    bfp_beat.ctx.beat.sec.seq       = seq;
    bfp_beat.ctx.bfp_exp            = bfp_exp;
    bfp_beat.ctx.mu_shift           = mu_shift;
    bfp_beat.mant8                  = mant8;
    bfp_beat.mant9                  = mant9;
    bfp_beat.mant12                 = mant12;
    bfp_beat.mant14                 = mant14;
    mulaw_beat.code8                = code8;
    mulaw_beat.code10               = code10;
    mod_beat.index                  = mod_index;
    mod_beat.ok                     = mod_ok;
  end

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  fhc_inline_check #(
      .CFG    (FHC_CFG_DEFAULT),
      .bfp_t  (fhc_bfp_beat_t),
      .mulaw_t(fhc_mulaw_beat_t),
      .mod_t  (fhc_mod_beat_t),
      .res_t  (fhc_check_res_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .bfp_beat  (bfp_beat),
      .mulaw_beat(mulaw_beat),
      .mod_beat  (mod_beat),
      .res_valid (res_valid),
      .res       (res),
      .busy      (busy)
  );

  // ===========================================================================
  // Result fields
  // ===========================================================================

  assign res_pass      = res.pass;
  assign res_sig       = res.sig_energy;
  assign res_err       = res.err_energy;
  assign res_comps     = res.ctx.beat.comps;
  assign res_beat_b    = res.ctx.beat.beat_b;
  assign res_sec_first = res.ctx.beat.sec_first;
  assign res_sec_last  = res.ctx.beat.sec_last;
  assign res_stream    = res.ctx.beat.sec.stream;
  assign res_start_prb = res.ctx.beat.sec.start_prb;
  assign res_prb_count = res.ctx.beat.sec.prb_count;
  assign res_mask      = res.ctx.beat.sec.mask;
  assign res_qam_bits  = res.ctx.beat.sec.qam_bits;
  assign res_step      = res.ctx.beat.sec.step;
  assign res_recip     = res.ctx.beat.sec.recip;
  assign res_budget    = res.ctx.beat.sec.budget;
  assign res_seq       = res.ctx.beat.sec.seq;
  assign res_bfp_exp   = res.ctx.bfp_exp;
  assign res_mu_shift  = res.ctx.mu_shift;

endmodule
