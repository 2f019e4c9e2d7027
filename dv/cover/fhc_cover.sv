// =============================================================================
// fhc_cover.sv : test plan cover points bound into fhc_top
// =============================================================================

module fhc_cover
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG = FHC_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Top-level ports
    input logic                     s_axis_iq_tvalid,
    input logic                     s_axis_iq_tready,
    input logic [    IQ_USER_W-1:0] s_axis_iq_tuser,
    input logic                     s_axis_iq_tlast,
    input logic                     m_axis_egress_tvalid,
    input logic                     m_axis_egress_tready,
    input logic [ EGRESS_BYTES-1:0] m_axis_egress_tkeep,
    input logic                     m_axis_egress_tlast,

    // Instance wiring of fhc_top
    input fhc_ctrl_t                ctrl,
    input fhc_err_evt_t             err_evt,
    input fhc_stat_evt_t            stat_evt,
    input logic                     beat_valid,
    input fhc_beat_t                beat,
    input logic                     check_res_valid,
    input fhc_check_res_t           check_res,
    input logic [FIFO_LEVEL_W-1:0]  fifo_level,
    input logic [  RESERVED_W-1:0]  reserved_beats,

    // Zero fill is invisible on the nets above, so it is read in the ingress
    input logic                     zero_fill
);

  // ===========================================================================
  // Chosen candidate
  // ===========================================================================

  // Same priority as the selector, from the check result and the section mask
  fhc_sec_t                 sec;
  logic [NUM_COMP_CAND-1:0] usable;
  logic [NUM_CAND-1:0]      chosen;

  assign sec    = check_res.ctx.beat.sec;
  assign usable = sec.mask & check_res.pass;

  always_comb begin
    chosen = '0;
    if (!check_res_valid) begin
      chosen = '0;
    end else if (usable == '0) begin
      chosen[CAND_PASS] = 1'b1;
    end else begin
      for (int c = NUM_COMP_CAND - 1; c >= 0; c--) begin
        if (usable[c]) begin
          chosen    = '0;
          chosen[c] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Open packet and open section
  // ===========================================================================

  // Both trackers start cleared and are cleared one edge into a reset, so that
  // the edge that first sees rst_n low still holds the state from before it.
  logic egress_open;
  logic iq_open;

  initial begin
    egress_open = 1'b0;
    iq_open     = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      egress_open <= 1'b0;
    end else if (m_axis_egress_tvalid && m_axis_egress_tready) begin
      egress_open <= !m_axis_egress_tlast;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      iq_open <= 1'b0;
    end else if (s_axis_iq_tvalid && s_axis_iq_tready) begin
      iq_open <= !s_axis_iq_tlast && (s_axis_iq_tuser[0] || iq_open);
    end
  end

  // ===========================================================================
  // Credit
  // ===========================================================================

  localparam int unsigned MAX_RESERVE = 3;

  logic [RESERVED_W:0] committed;
  logic                credit_short;

  assign committed    = (RESERVED_W + 1)'(fifo_level) + (RESERVED_W + 1)'(reserved_beats);
  assign credit_short = 32'(committed) + MAX_RESERVE > CFG.egress_fifo_depth;

  // ===========================================================================
  // Cover points
  // ===========================================================================

  // Candidates chosen
  c_cand_mod    : cover property (@(posedge clk) disable iff (!rst_n) chosen[CAND_MOD]);
  c_cand_bfp8   : cover property (@(posedge clk) disable iff (!rst_n) chosen[CAND_BFP8]);
  c_cand_mu8    : cover property (@(posedge clk) disable iff (!rst_n) chosen[CAND_MU8]);
  c_cand_bfp9   : cover property (@(posedge clk) disable iff (!rst_n) chosen[CAND_BFP9]);
  c_cand_mu10   : cover property (@(posedge clk) disable iff (!rst_n) chosen[CAND_MU10]);
  c_cand_bfp12  : cover property (@(posedge clk) disable iff (!rst_n) chosen[CAND_BFP12]);
  c_cand_bfp14  : cover property (@(posedge clk) disable iff (!rst_n) chosen[CAND_BFP14]);
  c_cand_pass   : cover property (@(posedge clk) disable iff (!rst_n) chosen[CAND_PASS]);

  // Statistics categories
  c_stat_mod      : cover property (@(posedge clk) disable iff (!rst_n)
    stat_evt.valid && stat_evt.category == STAT_MOD);
  c_stat_bfp      : cover property (@(posedge clk) disable iff (!rst_n)
    stat_evt.valid && stat_evt.category == STAT_BFP);
  c_stat_mulaw    : cover property (@(posedge clk) disable iff (!rst_n)
    stat_evt.valid && stat_evt.category == STAT_MULAW);
  c_stat_pass     : cover property (@(posedge clk) disable iff (!rst_n)
    stat_evt.valid && stat_evt.category == STAT_PASS);
  c_stat_fallback : cover property (@(posedge clk) disable iff (!rst_n)
    stat_evt.valid && stat_evt.category == STAT_FALLBACK);

  // Error events
  c_err_invalid     : cover property (@(posedge clk) disable iff (!rst_n) err_evt.invalid_desc);
  c_err_disabled    : cover property (@(posedge clk) disable iff (!rst_n) err_evt.disabled_sec);
  c_err_short       : cover property (@(posedge clk) disable iff (!rst_n) err_evt.short_sec);
  c_err_long        : cover property (@(posedge clk) disable iff (!rst_n) err_evt.long_sec);
  c_err_unmarked    : cover property (@(posedge clk) disable iff (!rst_n) err_evt.unmarked_beat);
  c_err_orphan_desc : cover property (@(posedge clk) disable iff (!rst_n) err_evt.orphan_desc);
  c_err_orphan_sec  : cover property (@(posedge clk) disable iff (!rst_n) err_evt.orphan_sec);

  // Egress flow
  c_flush_beat : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_egress_tvalid && m_axis_egress_tready && !m_axis_egress_tlast
      && m_axis_egress_tkeep != '1);
  c_egress_fifo_full : cover property (@(posedge clk) disable iff (!rst_n)
    32'(fifo_level) == CFG.egress_fifo_depth);
  c_iq_held_by_credit : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_iq_tvalid && !s_axis_iq_tready && ctrl.global_enable && credit_short);
  c_egress_backpressure : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_egress_tvalid && !m_axis_egress_tready);

  // Reset with a packet open, sampled at the first edge inside the reset
  c_reset_packet_open : cover property (@(posedge clk) !rst_n && egress_open);

  // Sections
  c_zero_fill : cover property (@(posedge clk) disable iff (!rst_n) zero_fill);
  c_section_1_prb : cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid && beat.sec_first && !beat.beat_b && beat.sec.prb_count == PRB_W'(1));
  c_section_273_prb : cover property (@(posedge clk) disable iff (!rst_n)
    beat_valid && beat.sec_first && !beat.beat_b
      && 32'(beat.sec.prb_count) == CFG.prb_limit);
  c_enable_cleared_open : cover property (@(posedge clk) disable iff (!rst_n)
    !ctrl.global_enable && iq_open);

  // Parameters in use
  c_budget_0 : cover property (@(posedge clk) disable iff (!rst_n)
    check_res_valid && sec.budget == BUDGET_W'(0));
  c_budget_31 : cover property (@(posedge clk) disable iff (!rst_n)
    check_res_valid && sec.budget == BUDGET_W'(31));
  c_mulaw_shift_0 : cover property (@(posedge clk) disable iff (!rst_n)
    (chosen[CAND_MU8] || chosen[CAND_MU10]) && check_res.ctx.mu_shift == SHIFT_W'(0));
  c_mulaw_shift_15 : cover property (@(posedge clk) disable iff (!rst_n)
    (chosen[CAND_MU8] || chosen[CAND_MU10]) && check_res.ctx.mu_shift == SHIFT_W'(15));
  c_mod_k1 : cover property (@(posedge clk) disable iff (!rst_n)
    chosen[CAND_MOD] && sec.qam_bits == QAM_W'(1));
  c_mod_k5 : cover property (@(posedge clk) disable iff (!rst_n)
    chosen[CAND_MOD] && sec.qam_bits == QAM_W'(5));
  c_bfp8_exp_9 : cover property (@(posedge clk) disable iff (!rst_n)
    chosen[CAND_BFP8] && check_res.ctx.bfp_exp[0] == EXP_W'(9));

endmodule

bind fhc_top fhc_cover #(
    .CFG(CFG)
) u_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axis_iq_tvalid    (s_axis_iq_tvalid),
    .s_axis_iq_tready    (s_axis_iq_tready),
    .s_axis_iq_tuser     (s_axis_iq_tuser),
    .s_axis_iq_tlast     (s_axis_iq_tlast),
    .m_axis_egress_tvalid(m_axis_egress_tvalid),
    .m_axis_egress_tready(m_axis_egress_tready),
    .m_axis_egress_tkeep (m_axis_egress_tkeep),
    .m_axis_egress_tlast (m_axis_egress_tlast),
    .ctrl                (ctrl),
    .err_evt             (err_evt),
    .stat_evt            (stat_evt),
    .beat_valid          (beat_valid),
    .beat                (beat),
    .check_res_valid     (check_res_valid),
    .check_res           (check_res),
    .fifo_level          (fifo_level),
    .reserved_beats      (reserved_beats),
    .zero_fill           (u_ingress.emit_zero)
);
