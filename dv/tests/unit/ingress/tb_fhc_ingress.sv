// =============================================================================
// tb_fhc_ingress.sv : ingress wrapper with flattened struct ports
// =============================================================================

module tb_fhc_ingress
  import fhc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                 s_axis_iq_tvalid,
    output logic                 s_axis_iq_tready,
    input  logic [IQ_DATA_W-1:0] s_axis_iq_tdata,
    input  logic [IQ_USER_W-1:0] s_axis_iq_tuser,
    input  logic                 s_axis_iq_tlast,

    input  logic                   s_axis_desc_tvalid,
    output logic                   s_axis_desc_tready,
    input  logic [DESC_DATA_W-1:0] s_axis_desc_tdata,

    input logic                            global_enable,
    input logic [         NUM_STREAMS-1:0] stream_enable,
    input logic [NUM_STREAMS*BUDGET_W-1:0] stream_budget,

    input  logic [FIFO_LEVEL_W-1:0] fifo_level,
    input  logic [   RESERVE_W-1:0] credit_return,
    output logic [  RESERVED_W-1:0] reserved_beats,

    output logic                 beat_valid,
    output logic [IQ_DATA_W-1:0] beat_comps,
    output logic [ STREAM_W-1:0] beat_stream,
    output logic [    PRB_W-1:0] beat_start_prb,
    output logic [    PRB_W-1:0] beat_prb_count,
    output logic [   MASK_W-1:0] beat_mask,
    output logic [    QAM_W-1:0] beat_qam_bits,
    output logic [   STEP_W-1:0] beat_step,
    output logic [  RECIP_W-1:0] beat_recip,
    output logic [ BUDGET_W-1:0] beat_budget,
    output logic [    SEQ_W-1:0] beat_seq,
    output logic                 beat_sec_first,
    output logic                 beat_sec_last,
    output logic                 beat_b,

    output logic [NUM_ERR-1:0] err_evt,
    output logic               busy
);

  fhc_ctrl_t    ctrl;
  fhc_beat_t    beat;
  fhc_err_evt_t err;
  logic         dut_rst_n;

  // Hold the block in reset until the testbench's first reset. The random
  // start state can show a clock edge at time zero with rst_n high.
  logic         reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_n & reset_seen;

  always_comb begin
    ctrl.global_enable = global_enable;
    ctrl.stream_enable = stream_enable;
    ctrl.stream_budget = stream_budget;
    ctrl.flush_timeout = TIMEOUT_W'(8);
  end

  fhc_ingress #(
      .CFG   (FHC_CFG_DEFAULT),
      .desc_t(fhc_desc_t),
      .beat_t(fhc_beat_t)
  ) u_dut (
      .clk               (clk),
      .rst_n             (dut_rst_n),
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
      .err_evt           (err),
      .busy              (busy)
  );

  assign beat_comps     = beat.comps;
  assign beat_stream    = beat.sec.stream;
  assign beat_start_prb = beat.sec.start_prb;
  assign beat_prb_count = beat.sec.prb_count;
  assign beat_mask      = beat.sec.mask;
  assign beat_qam_bits  = beat.sec.qam_bits;
  assign beat_step      = beat.sec.step;
  assign beat_recip     = beat.sec.recip;
  assign beat_budget    = beat.sec.budget;
  assign beat_seq       = beat.sec.seq;
  assign beat_sec_first = beat.sec_first;
  assign beat_sec_last  = beat.sec_last;
  assign beat_b         = beat.beat_b;
  assign err_evt        = err;

endmodule
