// =============================================================================
// tb_mulaw_enc.sv : mu-law encoder with flat ports
// =============================================================================

module tb_mulaw_enc
  import fhc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic [        IQ_DATA_W-1:0] in_comps,
    input  logic [          SHIFT_W-1:0] in_shift,
    output logic                         out_valid,
    output logic [ BEAT_COMPS*MU8_W-1:0] out_code8,
    output logic [BEAT_COMPS*MU10_W-1:0] out_code10
);

  fhc_exp_beat_t   in_beat;
  fhc_mulaw_beat_t out_beat;

  always_comb begin
    in_beat            = '0;
    in_beat.beat.comps = in_comps;
    in_beat.mu_shift   = in_shift;
  end

  assign out_code8  = out_beat.code8;
  assign out_code10 = out_beat.code10;

  fhc_mulaw_enc #(
      .in_t (fhc_exp_beat_t),
      .out_t(fhc_mulaw_beat_t)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_beat  (in_beat),
      .out_valid(out_valid),
      .out_beat (out_beat)
  );

endmodule
