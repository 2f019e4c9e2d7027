// =============================================================================
// fhc_top.sv : Reuss-FHC fronthaul compression engine top level
// =============================================================================

module fhc_top
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG = FHC_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Sample ingress
    input  logic                 s_axis_iq_tvalid,
    output logic                 s_axis_iq_tready,
    input  logic [IQ_DATA_W-1:0] s_axis_iq_tdata,
    input  logic [IQ_USER_W-1:0] s_axis_iq_tuser,
    input  logic                 s_axis_iq_tlast,

    // Section descriptors
    input  logic                   s_axis_desc_tvalid,
    output logic                   s_axis_desc_tready,
    input  logic [DESC_DATA_W-1:0] s_axis_desc_tdata,

    // Egress
    output logic                     m_axis_egress_tvalid,
    input  logic                     m_axis_egress_tready,
    output logic [EGRESS_DATA_W-1:0] m_axis_egress_tdata,
    output logic [ EGRESS_BYTES-1:0] m_axis_egress_tkeep,
    output logic                     m_axis_egress_tlast,

    // Configuration and statistics
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    output logic irq
);

  // ===========================================================================
  // Inter-unit nets
  // ===========================================================================

  fhc_ctrl_t                          ctrl;
  fhc_err_evt_t                       err_evt;
  fhc_stat_evt_t                      stat_evt;

  logic                               beat_valid;
  fhc_beat_t                          beat;
  logic                               exp_valid;
  fhc_exp_beat_t                      exp_beat;
  logic                               bfp_valid;
  fhc_bfp_beat_t                      bfp_beat;
  logic                               mulaw_valid;
  fhc_mulaw_beat_t                    mulaw_beat;
  logic                               mod_valid;
  fhc_mod_beat_t                      mod_beat;

  // Observation point: one inline check result per PRB
  logic                               check_res_valid;
  fhc_check_res_t                     check_res;

  logic            [FIFO_LEVEL_W-1:0] fifo_level;
  logic            [   RESERVE_W-1:0] credit_return;
  logic            [  RESERVED_W-1:0] reserved_beats;

  logic                               ingress_busy;
  logic                               exponent_busy;
  logic                               bfp_busy;
  logic                               check_busy;
  logic                               pack_busy;
  logic                               idle;

  // ===========================================================================
  // Ingress and section control
  // ===========================================================================

  fhc_ingress #(
      .CFG   (CFG),
      .desc_t(fhc_desc_t),
      .beat_t(fhc_beat_t)
  ) u_ingress (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_iq_tvalid  (s_axis_iq_tvalid),
      .s_axis_iq_tready  (s_axis_iq_tready),
      .s_axis_iq_tdata   (s_axis_iq_tdata),
      .s_axis_iq_tuser   (s_axis_iq_tuser),
      .s_axis_iq_tlast   (s_axis_iq_tlast),
      .s_axis_desc_tvalid(s_axis_desc_tvalid),
      .s_axis_desc_tready(s_axis_desc_tready),
      .s_axis_desc_tdata (s_axis_desc_tdata),
      .ctrl              (ctrl),
      .fifo_level        (fifo_level),
      .credit_return     (credit_return),
      .reserved_beats    (reserved_beats),
      .beat_valid        (beat_valid),
      .beat              (beat),
      .err_evt           (err_evt),
      .busy              (ingress_busy)
  );

  // ===========================================================================
  // PRB exponent
  // ===========================================================================

  fhc_prb_exponent #(
      .CFG  (CFG),
      .in_t (fhc_beat_t),
      .out_t(fhc_exp_beat_t)
  ) u_prb_exponent (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_beat  (beat),
      .out_valid(exp_valid),
      .out_beat (exp_beat),
      .busy     (exponent_busy)
  );

  // ===========================================================================
  // Candidate encoders
  // ===========================================================================

  fhc_bfp_bank #(
      .CFG  (CFG),
      .in_t (fhc_exp_beat_t),
      .out_t(fhc_bfp_beat_t)
  ) u_bfp_bank (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (exp_valid),
      .in_beat  (exp_beat),
      .out_valid(bfp_valid),
      .out_beat (bfp_beat),
      .busy     (bfp_busy)
  );

  fhc_mulaw_enc #(
      .CFG  (CFG),
      .in_t (fhc_exp_beat_t),
      .out_t(fhc_mulaw_beat_t)
  ) u_mulaw_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (exp_valid),
      .in_beat  (exp_beat),
      .out_valid(mulaw_valid),
      .out_beat (mulaw_beat)
  );

  fhc_modcomp #(
      .CFG  (CFG),
      .in_t (fhc_exp_beat_t),
      .out_t(fhc_mod_beat_t)
  ) u_modcomp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (exp_valid),
      .in_beat  (exp_beat),
      .out_valid(mod_valid),
      .out_beat (mod_beat)
  );

  // ===========================================================================
  // Inline decompressor and error check
  // ===========================================================================

  fhc_inline_check #(
      .CFG    (CFG),
      .bfp_t  (fhc_bfp_beat_t),
      .mulaw_t(fhc_mulaw_beat_t),
      .mod_t  (fhc_mod_beat_t),
      .res_t  (fhc_check_res_t)
  ) u_inline_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (bfp_valid),
      .bfp_beat  (bfp_beat),
      .mulaw_beat(mulaw_beat),
      .mod_beat  (mod_beat),
      .res_valid (check_res_valid),
      .res       (check_res),
      .busy      (check_busy)
  );

  // ===========================================================================
  // Selector, packer and egress
  // ===========================================================================

  fhc_select_pack #(
      .CFG    (CFG),
      .bfp_t  (fhc_bfp_beat_t),
      .mulaw_t(fhc_mulaw_beat_t),
      .mod_t  (fhc_mod_beat_t),
      .res_t  (fhc_check_res_t)
  ) u_select_pack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enc_valid           (bfp_valid),
      .bfp_beat            (bfp_beat),
      .mulaw_beat          (mulaw_beat),
      .mod_beat            (mod_beat),
      .res_valid           (check_res_valid),
      .res                 (check_res),
      .flush_timeout       (ctrl.flush_timeout),
      .reserved_beats      (reserved_beats),
      .fifo_level          (fifo_level),
      .credit_return       (credit_return),
      .stat_evt            (stat_evt),
      .m_axis_egress_tvalid(m_axis_egress_tvalid),
      .m_axis_egress_tready(m_axis_egress_tready),
      .m_axis_egress_tdata (m_axis_egress_tdata),
      .m_axis_egress_tkeep (m_axis_egress_tkeep),
      .m_axis_egress_tlast (m_axis_egress_tlast),
      .busy                (pack_busy)
  );

  // ===========================================================================
  // Registers and statistics
  // ===========================================================================

  assign idle = ~(ingress_busy | exponent_busy | bfp_busy | check_busy | pack_busy);

  fhc_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .ctrl       (ctrl),
      .err_evt    (err_evt),
      .stat_evt   (stat_evt),
      .idle       (idle),
      .irq        (irq)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_enc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    bfp_valid == mulaw_valid && bfp_valid == mod_valid)
  else $error("encoder outputs out of step");
`endif

endmodule
