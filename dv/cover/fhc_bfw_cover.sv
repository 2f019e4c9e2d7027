// =============================================================================
// fhc_bfw_cover.sv : test plan cover points bound into fhc_bfw_top
// =============================================================================

module fhc_bfw_cover
  import fhc_bfw_pkg::*;
#(
    parameter  fhc_bfw_cfg_t CFG     = FHC_BFW_CFG_DEFAULT,
    localparam int unsigned  STATE_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Top-level ports
    input logic                     s_axis_desc_tvalid,
    input logic                     s_axis_desc_tready,
    input logic                     s_axis_iq_tvalid,
    input logic                     s_axis_iq_tready,
    input logic [SAMPLE_USER_W-1:0] s_axis_iq_tuser,
    input logic                     s_axis_iq_tlast,
    input logic                     s_axis_bfw_tvalid,
    input logic                     s_axis_bfw_tready,
    input logic                     s_axis_bfw_tlast,
    input logic                     m_axis_out_tvalid,
    input logic                     m_axis_out_tready,
    input logic [   OUT_USER_W-1:0] m_axis_out_tuser,
    input logic                     m_axis_out_tlast,
    input logic                     apb_psel,
    input logic                     apb_penable,
    input logic                     apb_pwrite,
    input logic                     apb_pready,
    input logic                     apb_pslverr,
    input logic                     irq,

    // Instance wiring of fhc_bfw_top
    input bfw_ctrl_t ctrl,
    input bfw_evt_t  evt,
    input logic      fill_ready,
    input logic      job_valid,
    input bfw_job_t  job,
    input logic      job_release,
    input logic      buf_rd_en,
    input logic      beam_request,
    input logic      beam_boundary,
    input logic      step_valid,
    input bfw_step_t step,
    input logic      result_valid,
    input logic      idle,

    // Unit state that the wiring does not show
    input logic [STATE_W-1:0] ingress_state,
    input logic iq_head_valid,
    input logic iq_head_marked,
    input logic iq_head_last,
    input logic iq_pop,
    input logic desc_head_ready,
    input logic zero_fill,
    input logic weight_open,
    input logic clear_pending,
    input logic clear_now,
    input logic no_credit,
    input logic result_bypass
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // verilog_format: off
  localparam logic [LAYERS_W-1:0] ONE_LAYER  = LAYERS_W'(1);
  localparam logic [LAYERS_W-1:0] MAX_LAYERS = LAYERS_W'(CFG.max_layers);

  // The states are given by their place in the ingress state_e, because
  // the Verilator build cannot read enum items through the hierarchy.
  localparam logic [STATE_W-1:0] INGRESS_IDLE    = STATE_W'(0);
  localparam logic [STATE_W-1:0] INGRESS_DISCARD = STATE_W'(1);
  localparam logic [STATE_W-1:0] INGRESS_SECTION = STATE_W'(2);
  // verilog_format: on

  logic ingress_idle;
  logic ingress_discard;
  logic ingress_section;

  assign ingress_idle    = (ingress_state == INGRESS_IDLE);
  assign ingress_discard = (ingress_state == INGRESS_DISCARD);
  assign ingress_section = (ingress_state == INGRESS_SECTION);

  bfw_out_user_t out_user;
  logic          desc_take;
  logic          iq_take;
  logic          bfw_take;
  logic          out_take;
  logic          out_take_q;
  logic          apb_done;
  logic          pass_end_q;
  logic          job_release_q;
  logic          busy_q;

  assign out_user  = bfw_out_user_t'(m_axis_out_tuser);
  assign desc_take = s_axis_desc_tvalid & s_axis_desc_tready;
  assign iq_take   = s_axis_iq_tvalid & s_axis_iq_tready;
  assign bfw_take  = s_axis_bfw_tvalid & s_axis_bfw_tready;
  assign out_take  = m_axis_out_tvalid & m_axis_out_tready;
  assign apb_done  = apb_psel & apb_penable & apb_pready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_take_q    <= 1'b0;
      pass_end_q    <= 1'b0;
      job_release_q <= 1'b0;
    end else begin
      out_take_q    <= out_take;
      pass_end_q    <= step_valid && step.last;
      job_release_q <= job_release;
    end
  end

  // Sampled without reset, so that the reset cover sees the traffic the
  // reset cut. The initial value keeps the first reset from counting.
  initial busy_q = 1'b0;

  always @(posedge clk) begin
    busy_q <= rst_n && !idle;
  end

  // Labels stay on the line of their cover property, where the coverage
  // report finds them, so the formatter leaves these sections alone.
  // verilog_format: off

  // ===========================================================================
  // Descriptors and samples
  // ===========================================================================

  c_desc_taken : cover property (@(posedge clk) disable iff (!rst_n) desc_take);
  c_desc_stalled : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_desc_tvalid && !s_axis_desc_tready);
  c_desc_disabled : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_desc_tvalid && !ctrl.enable);
  c_iq_marked : cover property (@(posedge clk) disable iff (!rst_n)
    iq_take && s_axis_iq_tuser[MARK_BIT]);
  c_iq_last : cover property (@(posedge clk) disable iff (!rst_n) iq_take && s_axis_iq_tlast);
  c_iq_stalled : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_iq_tvalid && !s_axis_iq_tready);
  c_iq_stalled_slots_full : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_iq_tvalid && !s_axis_iq_tready && !fill_ready);
  c_marked_waits_desc : cover property (@(posedge clk) disable iff (!rst_n)
    ingress_idle && iq_head_valid && iq_head_marked && !desc_head_ready);
  c_marked_waits_enable : cover property (@(posedge clk) disable iff (!rst_n)
    ingress_idle && iq_head_valid && iq_head_marked && desc_head_ready && !ctrl.enable);

  // ===========================================================================
  // Framing
  // ===========================================================================

  c_desc_dropped : cover property (@(posedge clk) disable iff (!rst_n) evt.dropped);
  c_section_invalid : cover property (@(posedge clk) disable iff (!rst_n) evt.invalid);
  c_section_short : cover property (@(posedge clk) disable iff (!rst_n) evt.short_section);
  c_section_long : cover property (@(posedge clk) disable iff (!rst_n) evt.long_section);
  c_orphan_desc : cover property (@(posedge clk) disable iff (!rst_n) evt.orphan_desc);
  c_orphan_section : cover property (@(posedge clk) disable iff (!rst_n) evt.orphan_section);
  c_unmarked : cover property (@(posedge clk) disable iff (!rst_n) evt.unmarked);
  c_marked_in_section : cover property (@(posedge clk) disable iff (!rst_n)
    ingress_section && zero_fill);
  c_zero_fill : cover property (@(posedge clk) disable iff (!rst_n) zero_fill && !ingress_section);
  c_discard_to_tlast : cover property (@(posedge clk) disable iff (!rst_n)
    ingress_discard && iq_pop && iq_head_last);
  c_discard_to_marked : cover property (@(posedge clk) disable iff (!rst_n)
    ingress_discard && iq_head_valid && iq_head_marked);

  // ===========================================================================
  // PRB slots and sequencer
  // ===========================================================================

  c_prb_slots_full : cover property (@(posedge clk) disable iff (!rst_n) !fill_ready);
  c_prb_one_layer : cover property (@(posedge clk) disable iff (!rst_n)
    job_release && job.layers == ONE_LAYER);
  c_prb_max_layers : cover property (@(posedge clk) disable iff (!rst_n)
    job_release && job.layers == MAX_LAYERS);
  c_pass_back_to_back : cover property (@(posedge clk) disable iff (!rst_n)
    pass_end_q && step_valid && step.first);
  c_prb_back_to_back : cover property (@(posedge clk) disable iff (!rst_n)
    job_release_q && buf_rd_en);
  c_boundary_wait : cover property (@(posedge clk) disable iff (!rst_n)
    job_valid && beam_request && beam_boundary);
  c_credit_stall : cover property (@(posedge clk) disable iff (!rst_n)
    !beam_boundary && !buf_rd_en);
  c_result_slots_full : cover property (@(posedge clk) disable iff (!rst_n) no_credit);

  // ===========================================================================
  // Weights
  // ===========================================================================

  c_weight_beat : cover property (@(posedge clk) disable iff (!rst_n) bfw_take);
  c_weight_last : cover property (@(posedge clk) disable iff (!rst_n) bfw_take && s_axis_bfw_tlast);
  c_weight_stalled : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_bfw_tvalid && !s_axis_bfw_tready);
  c_weight_written : cover property (@(posedge clk) disable iff (!rst_n) evt.weight_written);
  c_weight_written_job_waiting : cover property (@(posedge clk) disable iff (!rst_n)
    evt.weight_written && job_valid);
  c_weight_discarded : cover property (@(posedge clk) disable iff (!rst_n)
    evt.weight_discarded && !ctrl.clear_beams);
  c_beam_unloaded : cover property (@(posedge clk) disable iff (!rst_n) evt.unloaded);

  // ===========================================================================
  // Clears
  // ===========================================================================

  c_clear_staged : cover property (@(posedge clk) disable iff (!rst_n)
    ctrl.clear_beams && evt.weight_discarded);
  c_clear_partial_transfer : cover property (@(posedge clk) disable iff (!rst_n)
    ctrl.clear_beams && weight_open);
  c_clear_again : cover property (@(posedge clk) disable iff (!rst_n)
    ctrl.clear_beams && clear_pending);
  c_clear_waits_prb : cover property (@(posedge clk) disable iff (!rst_n)
    clear_pending && !beam_boundary);
  c_clear_applied : cover property (@(posedge clk) disable iff (!rst_n) clear_now);

  // ===========================================================================
  // Output
  // ===========================================================================

  c_out_beat : cover property (@(posedge clk) disable iff (!rst_n) out_take);
  c_out_back_to_back : cover property (@(posedge clk) disable iff (!rst_n) out_take && out_take_q);
  c_out_held : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_out_tvalid && !m_axis_out_tready);
  c_out_held_slots_full : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_out_tvalid && !m_axis_out_tready && no_credit);
  c_out_prb_end : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_user.re == RE_W'(PRB_RES - 1));
  c_out_section_end : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && m_axis_out_tlast);
  c_out_saturated : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_user.saturated);
  c_result_bypass : cover property (@(posedge clk) disable iff (!rst_n) result_bypass);
  c_result_queued : cover property (@(posedge clk) disable iff (!rst_n)
    result_valid && !result_bypass);

  // ===========================================================================
  // Registers and reset
  // ===========================================================================

  c_apb_write : cover property (@(posedge clk) disable iff (!rst_n) apb_done && apb_pwrite);
  c_apb_read : cover property (@(posedge clk) disable iff (!rst_n) apb_done && !apb_pwrite);
  c_apb_error : cover property (@(posedge clk) disable iff (!rst_n) apb_done && apb_pslverr);
  c_irq : cover property (@(posedge clk) disable iff (!rst_n) irq);
  c_reset_in_traffic : cover property (@(posedge clk) !rst_n && busy_q);
  // verilog_format: on

endmodule

bind fhc_bfw_top fhc_bfw_cover #(
    .CFG(CFG)
) u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_desc_tvalid(s_axis_desc_tvalid),
    .s_axis_desc_tready(s_axis_desc_tready),
    .s_axis_iq_tvalid  (s_axis_iq_tvalid),
    .s_axis_iq_tready  (s_axis_iq_tready),
    .s_axis_iq_tuser   (s_axis_iq_tuser),
    .s_axis_iq_tlast   (s_axis_iq_tlast),
    .s_axis_bfw_tvalid (s_axis_bfw_tvalid),
    .s_axis_bfw_tready (s_axis_bfw_tready),
    .s_axis_bfw_tlast  (s_axis_bfw_tlast),
    .m_axis_out_tvalid (m_axis_out_tvalid),
    .m_axis_out_tready (m_axis_out_tready),
    .m_axis_out_tuser  (m_axis_out_tuser),
    .m_axis_out_tlast  (m_axis_out_tlast),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_pready        (apb_pready),
    .apb_pslverr       (apb_pslverr),
    .irq               (irq),
    .ctrl              (ctrl),
    .evt               (evt),
    .fill_ready        (fill_ready),
    .job_valid         (job_valid),
    .job               (job),
    .job_release       (job_release),
    .buf_rd_en         (buf_rd_en),
    .beam_request      (beam_request),
    .beam_boundary     (beam_boundary),
    .step_valid        (step_valid),
    .step              (step),
    .result_valid      (result_valid),
    .idle              (idle),
    .ingress_state     (u_ingress.state_q),
    .iq_head_valid     (u_ingress.iq_valid),
    .iq_head_marked    (u_ingress.beat_marked),
    .iq_head_last      (u_ingress.iq_head.last),
    .iq_pop            (u_ingress.iq_pop),
    .desc_head_ready   (u_ingress.head_ready),
    .zero_fill         (u_ingress.write_zero),
    .weight_open       (u_beam_table.open_q),
    .clear_pending     (u_beam_table.clear_pending_q),
    .clear_now         (u_beam_table.clear_now),
    .no_credit         (u_sequencer.credits_q == '0),
    .result_bypass     (u_egress.bypass)
);
