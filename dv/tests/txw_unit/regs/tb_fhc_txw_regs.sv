// =============================================================================
// tb_fhc_txw_regs.sv : two register units with flattened struct ports
// =============================================================================

module tb_fhc_txw_regs
  import fhc_txw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shared APB request
    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic                    apb_pwrite,
    input logic [  APB_ADDR_W-1:0] apb_paddr,
    input logic [  APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W/8-1:0] apb_pstrb,
    input logic [             2:0] apb_pprot,

    // Shared time and events
    input logic                                 time_locked,
    input logic                                 time_holdover,
    input logic                                 time_flush,
    input logic [                   TIME_W-1:0] time_now,
    input logic [                  FRAME_W-1:0] time_frame,
    input logic [               SUBFRAME_W-1:0] time_subframe,
    input logic                                 time_slot,
    input logic [                 SYMBOL_W-1:0] time_symbol,
    input logic                                 evt_time_jump,
    input logic                                 evt_missing_pps,
    input logic                                 evt_error_valid,
    input logic [                   TIME_W-1:0] evt_error,
    input logic                                 req_invalid,
    input logic                                 req_order,
    input logic                                 req_unlocked,
    input logic [              MAX_CLASSES-1:0] req_released,
    input logic [              MAX_CLASSES-1:0] req_released_late,
    input logic [              MAX_CLASSES-1:0] req_dropped_late,
    input logic [MAX_CLASSES*FLUSH_COUNT_W-1:0] intake_flushed,
    input logic [MAX_CLASSES*FLUSH_COUNT_W-1:0] queue_flushed,
    input logic [MAX_CLASSES*FLUSH_COUNT_W-1:0] release_flushed,
    input logic [            MAX_CLASSES*8-1:0] queue_level,
    input logic                                 idle,

    // Unit with the default configuration
    output logic [        APB_DATA_W-1:0] default_prdata,
    output logic                          default_pready,
    output logic                          default_pslverr,
    output logic                          default_irq,
    output logic                          default_enable,
    output logic                          default_flush,
    output logic                          default_resync,
    output logic                          default_resync_next,
    output logic [            TIME_W-1:0] default_pps_delay,
    output logic [           FRAME_W-1:0] default_frame_offset,
    output logic [            TIME_W-1:0] default_pps_tolerance,
    output logic [       MAX_CLASSES-1:0] default_class_enable,
    output logic [       MAX_CLASSES-1:0] default_late_send,
    output logic [MAX_CLASSES*TIME_W-1:0] default_open_advance,
    output logic [MAX_CLASSES*TIME_W-1:0] default_close_advance,

    // Unit with three classes and other reset values
    output logic [        APB_DATA_W-1:0] custom_prdata,
    output logic                          custom_pready,
    output logic                          custom_pslverr,
    output logic                          custom_irq,
    output logic                          custom_enable,
    output logic                          custom_flush,
    output logic                          custom_resync,
    output logic                          custom_resync_next,
    output logic [            TIME_W-1:0] custom_pps_delay,
    output logic [           FRAME_W-1:0] custom_frame_offset,
    output logic [            TIME_W-1:0] custom_pps_tolerance,
    output logic [       MAX_CLASSES-1:0] custom_class_enable,
    output logic [       MAX_CLASSES-1:0] custom_late_send,
    output logic [MAX_CLASSES*TIME_W-1:0] custom_open_advance,
    output logic [MAX_CLASSES*TIME_W-1:0] custom_close_advance
);

  // ===========================================================================
  // Configurations
  // ===========================================================================

  localparam fhc_txw_cfg_t CUSTOM_CFG = '{
      sym0_cycles: 20,
      sym_cycles: 16,
      frames_per_second: 4,
      sfn_frames: 16,
      num_classes: 3,
      queue_depth: 32,
      sync_stages: 2,
      enable_reset: 0,
      class_enable_reset: 0,
      pps_delay_reset: 32'h1234_5678,
      frame_offset_reset: 32'h0000_02A5,
      pps_tolerance_reset: 7,
      open_advance_reset: 32'h0001_2345,
      close_advance_reset: 32'h0000_0678
  };

  localparam int unsigned DEFAULT_LEVEL_W = $clog2(FHC_TXW_CFG_DEFAULT.queue_depth + 1);
  localparam int unsigned CUSTOM_LEVEL_W = $clog2(CUSTOM_CFG.queue_depth + 1);
  localparam logic [MAX_CLASSES-1:0] CUSTOM_PRESENT = MAX_CLASSES'((1 << CUSTOM_CFG.num_classes) - 1);

  // ===========================================================================
  // Struct inputs
  // ===========================================================================

  txw_time_t                                               now_time;
  txw_timer_evt_t                                          timer_evt;
  txw_req_evt_t                                            req_evt;
  txw_req_evt_t                                            custom_req_evt;
  txw_flush_count_t                                        intake_count;
  txw_flush_count_t                                        queue_count;
  txw_flush_count_t                                        release_count;
  txw_flush_count_t                                        custom_intake_count;
  txw_flush_count_t                                        custom_queue_count;
  txw_flush_count_t                                        custom_release_count;
  logic             [MAX_CLASSES-1:0][DEFAULT_LEVEL_W-1:0] default_level;
  logic             [MAX_CLASSES-1:0][ CUSTOM_LEVEL_W-1:0] custom_level;

  always_comb begin
    now_time                     = '0;
    now_time.locked              = time_locked;
    now_time.holdover            = time_holdover;
    now_time.flush               = time_flush;
    now_time.now                 = time_now;
    now_time.frame               = time_frame;
    now_time.subframe            = time_subframe;
    now_time.slot                = time_slot;
    now_time.symbol              = time_symbol;

    timer_evt                    = '0;
    timer_evt.time_jump          = evt_time_jump;
    timer_evt.missing_pps        = evt_missing_pps;
    timer_evt.error_valid        = evt_error_valid;
    timer_evt.error              = evt_error;

    req_evt                      = '0;
    req_evt.invalid              = req_invalid;
    req_evt.order                = req_order;
    req_evt.unlocked             = req_unlocked;
    req_evt.released             = req_released;
    req_evt.released_late        = req_released_late;
    req_evt.dropped_late         = req_dropped_late;

    // Classes the custom unit lacks carry no events
    custom_req_evt               = req_evt;
    custom_req_evt.released      = req_released & CUSTOM_PRESENT;
    custom_req_evt.released_late = req_released_late & CUSTOM_PRESENT;
    custom_req_evt.dropped_late  = req_dropped_late & CUSTOM_PRESENT;

    intake_count                 = intake_flushed;
    queue_count                  = queue_flushed;
    release_count                = release_flushed;
    for (int c = 0; c < MAX_CLASSES; c++) begin
      custom_intake_count[c]  = CUSTOM_PRESENT[c] ? intake_count[c] : '0;
      custom_queue_count[c]   = CUSTOM_PRESENT[c] ? queue_count[c] : '0;
      custom_release_count[c] = CUSTOM_PRESENT[c] ? release_count[c] : '0;
      default_level[c]        = queue_level[c*8+:DEFAULT_LEVEL_W];
      custom_level[c]         = queue_level[c*8+:CUSTOM_LEVEL_W];
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================

  txw_ctrl_t default_ctrl;
  txw_ctrl_t custom_ctrl;

  fhc_txw_regs #(
      .CFG(FHC_TXW_CFG_DEFAULT)
  ) u_default (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_prdata     (default_prdata),
      .apb_pready     (default_pready),
      .apb_pslverr    (default_pslverr),
      .ctrl           (default_ctrl),
      .resync_next    (default_resync_next),
      .now_time       (now_time),
      .timer_evt      (timer_evt),
      .req_evt        (req_evt),
      .intake_flushed (intake_count),
      .queue_flushed  (queue_count),
      .release_flushed(release_count),
      .queue_level    (default_level),
      .idle           (idle),
      .irq            (default_irq)
  );

  fhc_txw_regs #(
      .CFG(CUSTOM_CFG)
  ) u_custom (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_prdata     (custom_prdata),
      .apb_pready     (custom_pready),
      .apb_pslverr    (custom_pslverr),
      .ctrl           (custom_ctrl),
      .resync_next    (custom_resync_next),
      .now_time       (now_time),
      .timer_evt      (timer_evt),
      .req_evt        (custom_req_evt),
      .intake_flushed (custom_intake_count),
      .queue_flushed  (custom_queue_count),
      .release_flushed(custom_release_count),
      .queue_level    (custom_level),
      .idle           (idle),
      .irq            (custom_irq)
  );

  // ===========================================================================
  // Flattened control outputs
  // ===========================================================================

  assign default_enable        = default_ctrl.enable;
  assign default_flush         = default_ctrl.flush;
  assign default_resync        = default_ctrl.resync;
  assign default_pps_delay     = default_ctrl.pps_delay;
  assign default_frame_offset  = default_ctrl.frame_offset;
  assign default_pps_tolerance = default_ctrl.pps_tolerance;
  assign default_class_enable  = default_ctrl.class_enable;
  assign default_late_send     = default_ctrl.late_send;
  assign default_open_advance  = default_ctrl.open_advance;
  assign default_close_advance = default_ctrl.close_advance;

  assign custom_enable         = custom_ctrl.enable;
  assign custom_flush          = custom_ctrl.flush;
  assign custom_resync         = custom_ctrl.resync;
  assign custom_pps_delay      = custom_ctrl.pps_delay;
  assign custom_frame_offset   = custom_ctrl.frame_offset;
  assign custom_pps_tolerance  = custom_ctrl.pps_tolerance;
  assign custom_class_enable   = custom_ctrl.class_enable;
  assign custom_late_send      = custom_ctrl.late_send;
  assign custom_open_advance   = custom_ctrl.open_advance;
  assign custom_close_advance  = custom_ctrl.close_advance;

endmodule
