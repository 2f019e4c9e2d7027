// =============================================================================
// tb_modcomp.sv : modulation compressor with flat ports
// =============================================================================

module tb_modcomp
  import fhc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic [           IQ_DATA_W-1:0] in_comps,
    input  logic [              MASK_W-1:0] in_mask,
    input  logic [               QAM_W-1:0] in_qam_bits,
    input  logic [              STEP_W-1:0] in_step,
    input  logic [             RECIP_W-1:0] in_recip,
    output logic                            out_valid,
    output logic [BEAT_COMPS*MOD_IDX_W-1:0] out_index,
    output logic                            out_ok
);

  fhc_exp_beat_t in_beat;
  fhc_mod_beat_t out_beat;

  always_comb begin
    in_beat                   = '0;
    in_beat.beat.comps        = in_comps;
    in_beat.beat.sec.mask     = in_mask;
    in_beat.beat.sec.qam_bits = in_qam_bits;
    in_beat.beat.sec.step     = in_step;
    in_beat.beat.sec.recip    = in_recip;
  end

  assign out_index = out_beat.index;
  assign out_ok    = out_beat.ok;

  fhc_modcomp #(
      .in_t (fhc_exp_beat_t),
      .out_t(fhc_mod_beat_t)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_beat  (in_beat),
      .out_valid(out_valid),
      .out_beat (out_beat)
  );

endmodule
