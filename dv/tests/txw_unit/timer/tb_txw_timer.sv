// =============================================================================
// tb_txw_timer.sv : scaled timer with flattened struct ports
// =============================================================================

module tb_txw_timer
  import fhc_txw_pkg::*;
#(
    localparam int unsigned OBSERVED_W = 110
) (
    input logic clk,
    input logic rst_n,

    input logic             pps,
    input logic [TAI_W-1:0] tai_seconds,

    input logic               resync_next,
    input logic [ TIME_W-1:0] pps_delay,
    input logic [FRAME_W-1:0] frame_offset,
    input logic [ TIME_W-1:0] pps_tolerance,

    output logic                  locked,
    output logic                  holdover,
    output logic                  flush,
    output logic [    TIME_W-1:0] now,
    output logic [   FRAME_W-1:0] frame,
    output logic [SUBFRAME_W-1:0] subframe,
    output logic                  slot,
    output logic [  SYMBOL_W-1:0] symbol,

    output logic              time_jump,
    output logic              missing_pps,
    output logic              error_valid,
    output logic [TIME_W-1:0] error,

    output logic                  sym_tick,
    output logic                  time_valid,
    output logic [   FRAME_W-1:0] time_frame,
    output logic [SUBFRAME_W-1:0] time_subframe,
    output logic                  time_slot,
    output logic [  SYMBOL_W-1:0] time_symbol,

    output logic [OBSERVED_W-1:0] observed,
    output logic [OBSERVED_W-1:0] observed_default
);

  // ===========================================================================
  // Scaled configuration
  // ===========================================================================

  function automatic fhc_txw_cfg_t scaled_cfg();
    fhc_txw_cfg_t cfg;
    cfg                   = FHC_TXW_CFG_DEFAULT;
    cfg.sym0_cycles       = 20;
    cfg.sym_cycles        = 16;
    cfg.frames_per_second = 4;
    cfg.sfn_frames        = 16;
    return cfg;
  endfunction

  localparam fhc_txw_cfg_t CFG = scaled_cfg();

  // ===========================================================================
  // Reset gate
  // ===========================================================================

  // Hold the timer in reset until the testbench's first reset. The random
  // start state can show a clock edge at time zero with rst_n high.
  logic reset_seen;
  logic dut_rst_n;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_n & reset_seen;

  // ===========================================================================
  // Timer
  // ===========================================================================

  txw_ctrl_t      ctrl;
  txw_time_t      now_time;
  txw_timer_evt_t timer_evt;
  logic           resync;

  // RESYNC comes from a register, high for exactly its effect cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync <= 1'b0;
    end else begin
      resync <= resync_next;
    end
  end

  always_comb begin
    ctrl               = '0;
    ctrl.resync        = resync;
    ctrl.pps_delay     = pps_delay;
    ctrl.frame_offset  = frame_offset;
    ctrl.pps_tolerance = pps_tolerance;
  end

  fhc_txw_timer #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (dut_rst_n),
      .pps          (pps),
      .tai_seconds  (tai_seconds),
      .ctrl         (ctrl),
      .resync_next  (resync_next),
      .now_time     (now_time),
      .timer_evt    (timer_evt),
      .sym_tick     (sym_tick),
      .time_valid   (time_valid),
      .time_frame   (time_frame),
      .time_subframe(time_subframe),
      .time_slot    (time_slot),
      .time_symbol  (time_symbol)
  );

  assign locked = now_time.locked;
  assign holdover = now_time.holdover;
  assign flush = now_time.flush;
  assign now = now_time.now;
  assign frame = now_time.frame;
  assign subframe = now_time.subframe;
  assign slot = now_time.slot;
  assign symbol = now_time.symbol;

  assign time_jump = timer_evt.time_jump;
  assign missing_pps = timer_evt.missing_pps;
  assign error_valid = timer_evt.error_valid;
  assign error = timer_evt.error;

  // ===========================================================================
  // Observation
  // ===========================================================================

  // Every output in one word, read once a cycle by the testbench
  assign observed = {
    locked,
    holdover,
    flush,
    now,
    frame,
    subframe,
    slot,
    symbol,
    time_jump,
    missing_pps,
    error_valid,
    error,
    sym_tick,
    time_valid,
    time_frame,
    time_subframe,
    time_slot,
    time_symbol
  };

  // ===========================================================================
  // Default configuration
  // ===========================================================================

  // A second timer with the carrier's figures runs on the same inputs
  txw_time_t                       default_time;
  txw_timer_evt_t                  default_evt;
  logic                            default_tick;
  logic                            default_valid;
  logic           [   FRAME_W-1:0] default_frame;
  logic           [SUBFRAME_W-1:0] default_subframe;
  logic                            default_slot;
  logic           [  SYMBOL_W-1:0] default_symbol;

  fhc_txw_timer #(
      .CFG(FHC_TXW_CFG_DEFAULT)
  ) u_default (
      .clk          (clk),
      .rst_n        (dut_rst_n),
      .pps          (pps),
      .tai_seconds  (tai_seconds),
      .ctrl         (ctrl),
      .resync_next  (resync_next),
      .now_time     (default_time),
      .timer_evt    (default_evt),
      .sym_tick     (default_tick),
      .time_valid   (default_valid),
      .time_frame   (default_frame),
      .time_subframe(default_subframe),
      .time_slot    (default_slot),
      .time_symbol  (default_symbol)
  );

  assign observed_default = {
    default_time.locked,
    default_time.holdover,
    default_time.flush,
    default_time.now,
    default_time.frame,
    default_time.subframe,
    default_time.slot,
    default_time.symbol,
    default_evt.time_jump,
    default_evt.missing_pps,
    default_evt.error_valid,
    default_evt.error,
    default_tick,
    default_valid,
    default_frame,
    default_subframe,
    default_slot,
    default_symbol
  };

endmodule
