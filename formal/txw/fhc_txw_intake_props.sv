// =============================================================================
// fhc_txw_intake_props.sv : formal harness for the intake's queue pushes
// =============================================================================

module fhc_txw_intake_props
  import fhc_txw_pkg::*;
#(
    parameter int unsigned SYM0_CYCLES = 8,
    parameter int unsigned SYM_CYCLES  = 8,
    parameter int unsigned SFN_FRAMES  = 1,
    parameter int unsigned NUM_CLASSES = 2,
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input logic clk,

    // Section requests
    input logic                  s_axis_req_tvalid,
    input logic [REQ_DATA_W-1:0] s_axis_req_tdata,

    // Registers
    input logic                               reg_flush,
    input logic                               resync,
    input logic [MAX_CLASSES-1:0]             class_enable,
    input logic [MAX_CLASSES-1:0][TIME_W-1:0] open_advance,
    input logic [MAX_CLASSES-1:0][TIME_W-1:0] close_advance,

    // Timer loads at an alignment cycle
    input logic              align,
    input logic [TIME_W-1:0] align_time,

    // Queue room
    input logic [MAX_CLASSES-1:0] queue_full
);

  // ===========================================================================
  // Configuration
  // ===========================================================================

  localparam fhc_txw_cfg_t CFG = '{
      sym0_cycles:         SYM0_CYCLES,
      sym_cycles:          SYM_CYCLES,
      frames_per_second:   1,
      sfn_frames:          SFN_FRAMES,
      num_classes:         NUM_CLASSES,
      queue_depth:         QUEUE_DEPTH,
      sync_stages:         FHC_TXW_CFG_DEFAULT.sync_stages,
      enable_reset:        FHC_TXW_CFG_DEFAULT.enable_reset,
      class_enable_reset:  FHC_TXW_CFG_DEFAULT.class_enable_reset,
      pps_delay_reset:     FHC_TXW_CFG_DEFAULT.pps_delay_reset,
      frame_offset_reset:  FHC_TXW_CFG_DEFAULT.frame_offset_reset,
      pps_tolerance_reset: FHC_TXW_CFG_DEFAULT.pps_tolerance_reset,
      open_advance_reset:  FHC_TXW_CFG_DEFAULT.open_advance_reset,
      close_advance_reset: FHC_TXW_CFG_DEFAULT.close_advance_reset
  };

  // verilog_format: off
  localparam longint unsigned PERIOD = sfn_period(CFG);
  localparam longint unsigned HALF   = PERIOD / 2;

  localparam logic [TIME_W-1:0] LAST_TIME = TIME_W'(PERIOD - 1);
  localparam logic [TIME_W-1:0] HALF_TIME = TIME_W'(HALF);
  // verilog_format: on

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Timer model
  // ===========================================================================

  // A load while locked is a time jump and flushes in the loaded cycle, as in
  // the queue and release harness
  logic              locked_q;
  logic              jump_q;
  logic [TIME_W-1:0] now_q;
  logic              locked;
  logic              flush;

  assign locked = locked_q & ~resync;
  assign flush  = reg_flush | resync | jump_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      jump_q   <= 1'b0;
      now_q    <= '0;
    end else begin
      jump_q <= align & locked_q & ~resync;
      if (align) begin
        locked_q <= 1'b1;
        now_q    <= align_time;
      end else begin
        if (resync) begin
          locked_q <= 1'b0;
        end
        now_q <= (now_q == LAST_TIME) ? '0 : now_q + 1'b1;
      end
    end
  end

  txw_ctrl_t ctrl;
  txw_time_t now_time;

  always_comb begin
    ctrl               = '0;
    ctrl.flush         = reg_flush;
    ctrl.resync        = resync;
    ctrl.class_enable  = class_enable;
    ctrl.open_advance  = open_advance;
    ctrl.close_advance = close_advance;

    now_time           = '0;
    now_time.locked    = locked;
    now_time.flush     = resync | jump_q;
    now_time.now       = now_q;
  end

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  logic                   s_axis_req_tready;
  logic [MAX_CLASSES-1:0] push;
  txw_entry_t             push_entry;
  logic                   evt_invalid;
  logic                   evt_order;
  logic                   evt_unlocked;
  txw_flush_count_t       intake_flushed;
  logic                   intake_busy;
  logic [MAX_CLASSES-1:0] room_full;

  // Classes at or above num_classes have no queue and read full, as in the top
  always_comb begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      room_full[c] = (c < NUM_CLASSES) ? queue_full[c] : 1'b1;
    end
  end

  fhc_txw_intake #(
      .CFG    (CFG),
      .req_t  (txw_req_t),
      .entry_t(txw_entry_t)
  ) u_intake (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_req_tvalid(s_axis_req_tvalid),
      .s_axis_req_tready(s_axis_req_tready),
      .s_axis_req_tdata (s_axis_req_tdata),
      .ctrl             (ctrl),
      .now_time         (now_time),
      .flush            (flush),
      .push             (push),
      .push_entry       (push_entry),
      .queue_full       (room_full),
      .evt_invalid      (evt_invalid),
      .evt_order        (evt_order),
      .evt_unlocked     (evt_unlocked),
      .flushed          (intake_flushed),
      .busy             (intake_busy)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Both advances of every class are below P/2
  always_comb begin
    assume (align_time <= LAST_TIME);
    for (int c = 0; c < MAX_CLASSES; c++) begin
      assume (open_advance[c] < HALF_TIME && close_advance[c] < HALF_TIME);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The pushes that the queue and release harness assumes
  logic [TIME_W-1:0] window_span;

  assign window_span = (push_entry.close_time >= push_entry.open_time)
                     ? push_entry.close_time - push_entry.open_time
                     : push_entry.close_time + TIME_W'(PERIOD) - push_entry.open_time;

  a_one_push :
  assert property (@(posedge clk) !rst_n || (push & (push - 1'b1)) == '0);

  a_push_room :
  assert property (@(posedge clk) !rst_n || (push & room_full) == '0);

  a_push_locked :
  assert property (@(posedge clk) !rst_n || push == '0 || (locked && !flush));

  a_push_class :
  assert property (@(posedge clk)
    !rst_n || push == '0 || push == MAX_CLASSES'(1 << push_entry.req.class_id));

  a_push_times :
  assert property (@(posedge clk)
    !rst_n || push == '0 || (push_entry.open_time <= LAST_TIME
                             && push_entry.close_time <= LAST_TIME && window_span != HALF_TIME));

  // ===========================================================================
  // Covers
  // ===========================================================================

  c_push_wide :
  cover property (@(posedge clk) rst_n && push[NUM_CLASSES-1] && window_span > TIME_W'(SYM_CYCLES));

endmodule
