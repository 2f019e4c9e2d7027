// =============================================================================
// fhc_txw_cover.sv : test plan cover points bound into fhc_txw_top
// =============================================================================

module fhc_txw_cover
  import fhc_txw_pkg::*;
#(
    parameter fhc_txw_cfg_t CFG     = FHC_TXW_CFG_DEFAULT,
    parameter int unsigned  LEVEL_W = 7
) (
    input logic clk,
    input logic rst_n,

    // Top-level ports
    input logic                  s_axis_req_tvalid,
    input logic                  s_axis_req_tready,
    input logic                  m_axis_rel_tvalid,
    input logic                  m_axis_rel_tready,
    input logic [REQ_DATA_W-1:0] m_axis_rel_tdata,
    input logic [REL_USER_W-1:0] m_axis_rel_tuser,
    input logic                  sym_tick,
    input logic                  irq,

    // Instance wiring of fhc_txw_top
    input txw_ctrl_t                               ctrl,
    input txw_time_t                               now_time,
    input txw_timer_evt_t                          timer_evt,
    input txw_req_evt_t                            req_evt,
    input logic                                    flush,
    input logic             [MAX_CLASSES-1:0]      queue_full,
    input logic             [MAX_CLASSES-1:0][LEVEL_W-1:0] queue_level,
    input logic             [MAX_CLASSES-1:0]      head_valid,
    input logic             [MAX_CLASSES-1:0]      pop,
    input logic                                    intake_busy
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  txw_req_t               rel_req;
  logic                   rel_take;
  logic                   rel_take_q;
  logic [CLASS_W-1:0]     rel_class_q;
  logic                   queued;
  logic [MAX_CLASSES-1:0] occupied;

  assign rel_req  = txw_req_t'(m_axis_rel_tdata);
  assign rel_take = m_axis_rel_tvalid & m_axis_rel_tready;

  always_comb begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      occupied[c] = (queue_level[c] != '0);
    end
  end

  assign queued = |occupied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_take_q  <= 1'b0;
      rel_class_q <= '0;
    end else begin
      rel_take_q  <= rel_take;
      rel_class_q <= rel_req.class_id;
    end
  end

  // ===========================================================================
  // Release stream
  // ===========================================================================

  c_release_on_time : cover property (@(posedge clk) disable iff (!rst_n)
    rel_take && !m_axis_rel_tuser[0]);
  c_release_late : cover property (@(posedge clk) disable iff (!rst_n)
    rel_take && m_axis_rel_tuser[0]);
  c_release_back_to_back : cover property (@(posedge clk) disable iff (!rst_n)
    rel_take && rel_take_q && rel_req.class_id == rel_class_q);
  c_release_held : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_rel_tvalid && !m_axis_rel_tready);
  c_four_heads : cover property (@(posedge clk) disable iff (!rst_n)
    head_valid == '1 && now_time.locked && ctrl.enable);

  // ===========================================================================
  // Late handling
  // ===========================================================================

  c_drop_late_policy : cover property (@(posedge clk) disable iff (!rst_n)
    (req_evt.dropped_late & ~ctrl.late_send) != '0 && ctrl.enable);
  c_drop_late_disabled : cover property (@(posedge clk) disable iff (!rst_n)
    req_evt.dropped_late != '0 && !ctrl.enable);
  c_drop_late_while_held : cover property (@(posedge clk) disable iff (!rst_n)
    req_evt.dropped_late != '0 && m_axis_rel_tvalid && !m_axis_rel_tready);

  // ===========================================================================
  // Intake
  // ===========================================================================

  c_drop_invalid : cover property (@(posedge clk) disable iff (!rst_n) req_evt.invalid);
  c_drop_order : cover property (@(posedge clk) disable iff (!rst_n) req_evt.order);
  c_drop_unlocked : cover property (@(posedge clk) disable iff (!rst_n) req_evt.unlocked);
  c_queue_full_stall : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_req_tvalid && !s_axis_req_tready && queue_full != '0);
  c_queue_full_pop : cover property (@(posedge clk) disable iff (!rst_n)
    (queue_full & pop) != '0);

  // ===========================================================================
  // Flush
  // ===========================================================================

  c_flush_register : cover property (@(posedge clk) disable iff (!rst_n) ctrl.flush);
  c_flush_resync : cover property (@(posedge clk) disable iff (!rst_n) ctrl.resync);
  c_flush_time_jump : cover property (@(posedge clk) disable iff (!rst_n) timer_evt.time_jump);
  c_flush_queued : cover property (@(posedge clk) disable iff (!rst_n) flush && queued);
  c_flush_intake_busy : cover property (@(posedge clk) disable iff (!rst_n)
    flush && intake_busy);
  c_flush_output_held : cover property (@(posedge clk) disable iff (!rst_n)
    flush && m_axis_rel_tvalid && !m_axis_rel_tready);

  // ===========================================================================
  // Timer
  // ===========================================================================

  c_lock : cover property (@(posedge clk) disable iff (!rst_n)
    now_time.locked && !$past(now_time.locked));
  c_pps_error_absorbed : cover property (@(posedge clk) disable iff (!rst_n)
    timer_evt.error_valid && timer_evt.error != '0 && !timer_evt.time_jump);
  c_holdover : cover property (@(posedge clk) disable iff (!rst_n) timer_evt.missing_pps);
  c_holdover_release : cover property (@(posedge clk) disable iff (!rst_n)
    now_time.holdover && rel_take);
  c_sfn_wrap : cover property (@(posedge clk) disable iff (!rst_n)
    now_time.locked && sym_tick && now_time.now == '0);
  c_irq : cover property (@(posedge clk) disable iff (!rst_n) irq);

endmodule

bind fhc_txw_top fhc_txw_cover #(
    .CFG    (CFG),
    .LEVEL_W(LEVEL_W)
) u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_req_tvalid(s_axis_req_tvalid),
    .s_axis_req_tready(s_axis_req_tready),
    .m_axis_rel_tvalid(m_axis_rel_tvalid),
    .m_axis_rel_tready(m_axis_rel_tready),
    .m_axis_rel_tdata (m_axis_rel_tdata),
    .m_axis_rel_tuser (m_axis_rel_tuser),
    .sym_tick         (sym_tick),
    .irq              (irq),
    .ctrl             (ctrl),
    .now_time         (now_time),
    .timer_evt        (timer_evt),
    .req_evt          (req_evt),
    .flush            (flush),
    .queue_full       (queue_full),
    .queue_level      (queue_level),
    .head_valid       (head_valid),
    .pop              (pop),
    .intake_busy      (intake_busy)
);
