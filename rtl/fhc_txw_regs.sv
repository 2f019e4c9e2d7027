// =============================================================================
// fhc_txw_regs.sv : scheduler APB4 registers, status and counters
// =============================================================================

module fhc_txw_regs
  import fhc_txw_pkg::*;
#(
    parameter  fhc_txw_cfg_t CFG           = FHC_TXW_CFG_DEFAULT,
    parameter  type          ctrl_t        = txw_ctrl_t,
    parameter  type          time_t        = txw_time_t,
    parameter  type          timer_evt_t   = txw_timer_evt_t,
    parameter  type          req_evt_t     = txw_req_evt_t,
    parameter  type          flush_count_t = txw_flush_count_t,
    localparam int unsigned  LEVEL_W       = $clog2(CFG.queue_depth + 1)
) (
    input logic clk,
    input logic rst_n,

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

    output ctrl_t ctrl,
    output logic  resync_next,

    input time_t        now_time,
    input timer_evt_t   timer_evt,
    input req_evt_t     req_evt,
    input flush_count_t intake_flushed,
    input flush_count_t queue_flushed,
    input flush_count_t release_flushed,

    input logic [MAX_CLASSES-1:0][LEVEL_W-1:0] queue_level,
    input logic                                idle,

    output logic irq
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned CLASSES   = CFG.num_classes;
  localparam int unsigned WORD_W    = APB_ADDR_W - 2;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned BYTE_W    = 8;
  localparam int unsigned BYTES     = APB_DATA_W / BYTE_W;
  localparam int unsigned STICKY_W  = 6;
  localparam int unsigned SUM_W     = FLUSH_COUNT_W + 2;

  localparam logic [WORD_W-1:0] WORD_ID            = WORD_W'(12'h000 >> 2);
  localparam logic [WORD_W-1:0] WORD_VERSION       = WORD_W'(12'h004 >> 2);
  localparam logic [WORD_W-1:0] WORD_CTRL          = WORD_W'(12'h008 >> 2);
  localparam logic [WORD_W-1:0] WORD_STATUS        = WORD_W'(12'h00C >> 2);
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE    = WORD_W'(12'h010 >> 2);
  localparam logic [WORD_W-1:0] WORD_PPS_DELAY     = WORD_W'(12'h014 >> 2);
  localparam logic [WORD_W-1:0] WORD_FRAME_OFFSET  = WORD_W'(12'h018 >> 2);
  localparam logic [WORD_W-1:0] WORD_PPS_TOLERANCE = WORD_W'(12'h01C >> 2);
  localparam logic [WORD_W-1:0] WORD_PPS_ERROR     = WORD_W'(12'h020 >> 2);
  localparam logic [WORD_W-1:0] WORD_TIME_LO       = WORD_W'(12'h024 >> 2);
  localparam logic [WORD_W-1:0] WORD_TIME_HI       = WORD_W'(12'h028 >> 2);
  localparam logic [WORD_W-1:0] WORD_INFO          = WORD_W'(12'h02C >> 2);
  localparam logic [WORD_W-1:0] WORD_DROP_INVALID  = WORD_W'(12'h030 >> 2);
  localparam logic [WORD_W-1:0] WORD_DROP_ORDER    = WORD_W'(12'h034 >> 2);
  localparam logic [WORD_W-1:0] WORD_DROP_UNLOCKED = WORD_W'(12'h038 >> 2);
  localparam logic [WORD_W-1:0] WORD_CLASS_BASE    = WORD_W'(12'h100 >> 2);

  // Eight words per class
  localparam int unsigned CLASS_STRIDE_W = 3;
  localparam int unsigned CLASS_WORDS    = CLASSES << CLASS_STRIDE_W;

  localparam logic [CLASS_STRIDE_W-1:0] CLASS_OPEN_ADVANCE  = 3'd0;
  localparam logic [CLASS_STRIDE_W-1:0] CLASS_CLOSE_ADVANCE = 3'd1;
  localparam logic [CLASS_STRIDE_W-1:0] CLASS_CFG           = 3'd2;
  localparam logic [CLASS_STRIDE_W-1:0] CLASS_LEVEL         = 3'd3;
  localparam logic [CLASS_STRIDE_W-1:0] CLASS_RELEASED      = 3'd4;
  localparam logic [CLASS_STRIDE_W-1:0] CLASS_RELEASED_LATE = 3'd5;
  localparam logic [CLASS_STRIDE_W-1:0] CLASS_DROPPED_LATE  = 3'd6;
  localparam logic [CLASS_STRIDE_W-1:0] CLASS_FLUSHED       = 3'd7;

  // Field positions
  localparam int unsigned CTRL_ENABLE_BIT      = 0;
  localparam int unsigned CTRL_RESYNC_BIT      = 1;
  localparam int unsigned CTRL_FLUSH_BIT       = 2;
  localparam int unsigned CTRL_STATS_CLEAR_BIT = 3;
  localparam int unsigned STATUS_LOCKED_BIT    = 0;
  localparam int unsigned STATUS_HOLDOVER_BIT  = 1;
  localparam int unsigned STATUS_IDLE_BIT      = 2;
  localparam int unsigned STATUS_STICKY_LSB    = 8;
  localparam int unsigned INFO_CLASSES_LSB     = 0;
  localparam int unsigned INFO_DEPTH_LSB       = 8;
  localparam int unsigned INFO_DEPTH_W         = 16;
  localparam int unsigned TIME_FRAME_LSB       = 0;
  localparam int unsigned TIME_SUBFRAME_LSB    = 10;
  localparam int unsigned TIME_SLOT_BIT        = 14;
  localparam int unsigned TIME_SYMBOL_LSB      = 16;
  localparam int unsigned TIME_LOCKED_BIT      = 31;
  localparam int unsigned CLASS_ENABLE_BIT     = 0;
  localparam int unsigned CLASS_LATE_SEND_BIT  = 1;

  // Sticky bits, in STATUS order from bit 8
  localparam int unsigned STICKY_INVALID     = 0;
  localparam int unsigned STICKY_ORDER       = 1;
  localparam int unsigned STICKY_UNLOCKED    = 2;
  localparam int unsigned STICKY_LATE        = 3;
  localparam int unsigned STICKY_TIME_JUMP   = 4;
  localparam int unsigned STICKY_MISSING_PPS = 5;

  localparam logic [MAX_CLASSES-1:0] PRESENT = MAX_CLASSES'((1 << CLASSES) - 1);
  // verilog_format: on

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic [        WORD_W-1:0] word;
  logic [        WORD_W-1:0] class_offset;
  logic [       CLASS_W-1:0] class_index;
  logic [CLASS_STRIDE_W-1:0] class_register;
  logic                      hit_global;
  logic                      hit_class;
  logic                      mapped;

  assign word           = apb_paddr[APB_ADDR_W-1:2];
  assign class_offset   = word - WORD_CLASS_BASE;
  assign class_index    = class_offset[CLASS_STRIDE_W+:CLASS_W];
  assign class_register = class_offset[CLASS_STRIDE_W-1:0];

  assign hit_global     = word <= WORD_DROP_UNLOCKED;
  assign hit_class      = word >= WORD_CLASS_BASE && class_offset < WORD_W'(CLASS_WORDS);
  assign mapped         = hit_global | hit_class;

  // ===========================================================================
  // APB handshake
  // ===========================================================================

  // Every APB output is a flop. A write's ready and error are therefore
  // decided in its setup phase, and a read's in its first access cycle.
  logic access;
  logic ready_d;
  logic ready_q;
  logic error_q;
  logic read_capture;
  logic write_access;

  assign access       = apb_psel & apb_penable;
  assign ready_d      = apb_psel & ~ready_q & (apb_pwrite | apb_penable);
  assign read_capture = access & ~apb_pwrite & ~ready_q;
  assign write_access = access & apb_pwrite & ready_q & mapped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
      error_q <= ready_d & ~mapped;
    end
  end

  assign apb_pready  = ready_q;
  assign apb_pslverr = error_q;

  // Byte lanes of a write
  logic [APB_DATA_W-1:0] write_mask;
  logic [APB_DATA_W-1:0] write_ones;

  always_comb begin
    for (int b = 0; b < BYTES; b++) begin
      write_mask[b*BYTE_W+:BYTE_W] = {BYTE_W{apb_pstrb[b]}};
    end
  end

  assign write_ones = apb_pwdata & write_mask;

  function automatic logic [APB_DATA_W-1:0] merge(logic [APB_DATA_W-1:0] old_value);
    return (old_value & ~write_mask) | write_ones;
  endfunction

  logic write_ctrl;
  logic write_status;
  logic write_irq_enable;
  logic write_pps_delay;
  logic write_frame_offset;
  logic write_pps_tolerance;

  assign write_ctrl          = write_access && word == WORD_CTRL;
  assign write_status        = write_access && word == WORD_STATUS;
  assign write_irq_enable    = write_access && word == WORD_IRQ_ENABLE;
  assign write_pps_delay     = write_access && word == WORD_PPS_DELAY;
  assign write_frame_offset  = write_access && word == WORD_FRAME_OFFSET;
  assign write_pps_tolerance = write_access && word == WORD_PPS_TOLERANCE;

  // ===========================================================================
  // Control and timer settings
  // ===========================================================================

  logic                enable_q;
  logic                resync_q;
  logic                flush_q;
  logic                stats_clear_q;
  logic [  TIME_W-1:0] pps_delay_q;
  logic [ FRAME_W-1:0] frame_offset_q;
  logic [  TIME_W-1:0] pps_tolerance_q;
  logic [STICKY_W-1:0] irq_enable_q;

  // Command bits are pulses in the effect cycle and read back as zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q      <= 1'(CFG.enable_reset);
      resync_q      <= 1'b0;
      flush_q       <= 1'b0;
      stats_clear_q <= 1'b0;
    end else begin
      if (write_ctrl && apb_pstrb[CTRL_ENABLE_BIT/BYTE_W]) begin
        enable_q <= apb_pwdata[CTRL_ENABLE_BIT];
      end
      resync_q      <= write_ctrl & write_ones[CTRL_RESYNC_BIT];
      flush_q       <= write_ctrl & write_ones[CTRL_FLUSH_BIT];
      stats_clear_q <= write_ctrl & write_ones[CTRL_STATS_CLEAR_BIT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_delay_q     <= TIME_W'(CFG.pps_delay_reset);
      frame_offset_q  <= FRAME_W'(CFG.frame_offset_reset);
      pps_tolerance_q <= TIME_W'(CFG.pps_tolerance_reset);
      irq_enable_q    <= '0;
    end else begin
      if (write_pps_delay) begin
        pps_delay_q <= merge(pps_delay_q);
      end
      if (write_frame_offset) begin
        frame_offset_q <= FRAME_W'(merge(APB_DATA_W'(frame_offset_q)));
      end
      if (write_pps_tolerance) begin
        pps_tolerance_q <= merge(pps_tolerance_q);
      end
      if (write_irq_enable && apb_pstrb[STATUS_STICKY_LSB/BYTE_W]) begin
        irq_enable_q <= apb_pwdata[STATUS_STICKY_LSB+:STICKY_W];
      end
    end
  end

  // The timer registers its lock outputs from the RESYNC write's access phase
  assign resync_next = write_ctrl & write_ones[CTRL_RESYNC_BIT];

  // ===========================================================================
  // Status, phase error and interrupt
  // ===========================================================================

  logic [STICKY_W-1:0] sticky_event;
  logic [STICKY_W-1:0] sticky_clear;
  logic [STICKY_W-1:0] sticky_d;
  logic [STICKY_W-1:0] sticky_q;
  logic [STICKY_W-1:0] irq_enable_d;
  logic                irq_q;
  logic [  TIME_W-1:0] pps_error_q;

  always_comb begin
    sticky_event                     = '0;
    sticky_event[STICKY_INVALID]     = req_evt.invalid;
    sticky_event[STICKY_ORDER]       = req_evt.order;
    sticky_event[STICKY_UNLOCKED]    = req_evt.unlocked;
    sticky_event[STICKY_LATE]        = |(req_evt.released_late | req_evt.dropped_late);
    sticky_event[STICKY_TIME_JUMP]   = timer_evt.time_jump;
    sticky_event[STICKY_MISSING_PPS] = timer_evt.missing_pps;
  end

  assign sticky_clear = write_status ? write_ones[STATUS_STICKY_LSB+:STICKY_W] : '0;

  // An event wins over a write 1 to clear in the same cycle
  assign sticky_d = (sticky_q & ~sticky_clear) | sticky_event;

  assign irq_enable_d = (write_irq_enable && apb_pstrb[STATUS_STICKY_LSB/BYTE_W])
                      ? apb_pwdata[STATUS_STICKY_LSB+:STICKY_W] : irq_enable_q;

  // The interrupt is registered from the next status and enables, so that it
  // changes in the same cycle as the values software reads.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      sticky_q <= sticky_d;
      irq_q    <= |(sticky_d & irq_enable_d);
    end
  end

  assign irq = irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_error_q <= '0;
    end else if (timer_evt.error_valid) begin
      pps_error_q <= timer_evt.error;
    end
  end

  // ===========================================================================
  // Time snapshot
  // ===========================================================================

  // TIME_LO is returned straight from the capture cycle, so only the linear
  // time needs a register.
  logic                  read_time_lo;
  logic [    TIME_W-1:0] time_hi_q;
  logic [APB_DATA_W-1:0] time_lo;

  assign read_time_lo = read_capture && word == WORD_TIME_LO;

  always_comb begin
    time_lo                                = '0;
    time_lo[TIME_FRAME_LSB+:FRAME_W]       = now_time.frame;
    time_lo[TIME_SUBFRAME_LSB+:SUBFRAME_W] = now_time.subframe;
    time_lo[TIME_SLOT_BIT]                 = now_time.slot;
    time_lo[TIME_SYMBOL_LSB+:SYMBOL_W]     = now_time.symbol;
    time_lo[TIME_LOCKED_BIT]               = now_time.locked;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_hi_q <= '0;
    end else if (read_time_lo) begin
      time_hi_q <= now_time.now;
    end
  end

  // ===========================================================================
  // Global counters
  // ===========================================================================

  // A clear zeroes the base of the next sum, so that events of the access
  // cycle are dropped and events of the effect cycle are counted.
  function automatic logic [COUNTER_W-1:0] counted(logic [COUNTER_W-1:0] count,
                                                   logic [COUNTER_W-1:0] increment);
    return (stats_clear_q ? '0 : count) + increment;
  endfunction

  logic [COUNTER_W-1:0] drop_invalid_q;
  logic [COUNTER_W-1:0] drop_order_q;
  logic [COUNTER_W-1:0] drop_unlocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_invalid_q  <= '0;
      drop_order_q    <= '0;
      drop_unlocked_q <= '0;
    end else begin
      drop_invalid_q  <= counted(drop_invalid_q, COUNTER_W'(req_evt.invalid));
      drop_order_q    <= counted(drop_order_q, COUNTER_W'(req_evt.order));
      drop_unlocked_q <= counted(drop_unlocked_q, COUNTER_W'(req_evt.unlocked));
    end
  end

  // ===========================================================================
  // Class registers and counters
  // ===========================================================================

  logic [MAX_CLASSES-1:0]                 class_enable;
  logic [MAX_CLASSES-1:0]                 late_send;
  logic [MAX_CLASSES-1:0][    TIME_W-1:0] open_advance;
  logic [MAX_CLASSES-1:0][    TIME_W-1:0] close_advance;
  logic [MAX_CLASSES-1:0][APB_DATA_W-1:0] class_read;

  for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_class
    if (c < CLASSES) begin : g_present
      logic                 write_class;
      logic                 class_enable_q;
      logic                 late_send_q;
      logic [   TIME_W-1:0] open_advance_q;
      logic [   TIME_W-1:0] close_advance_q;
      logic [COUNTER_W-1:0] released_q;
      logic [COUNTER_W-1:0] released_late_q;
      logic [COUNTER_W-1:0] dropped_late_q;
      logic [COUNTER_W-1:0] flushed_q;
      logic [    SUM_W-1:0] flushed_sum;

      assign write_class = write_access && hit_class && class_index == CLASS_W'(c);

      // Settings
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          class_enable_q  <= 1'(CFG.class_enable_reset);
          late_send_q     <= 1'b0;
          open_advance_q  <= TIME_W'(CFG.open_advance_reset);
          close_advance_q <= TIME_W'(CFG.close_advance_reset);
        end else if (write_class) begin
          if (class_register == CLASS_OPEN_ADVANCE) begin
            open_advance_q <= merge(open_advance_q);
          end
          if (class_register == CLASS_CLOSE_ADVANCE) begin
            close_advance_q <= merge(close_advance_q);
          end
          if (class_register == CLASS_CFG && apb_pstrb[CLASS_ENABLE_BIT/BYTE_W]) begin
            class_enable_q <= apb_pwdata[CLASS_ENABLE_BIT];
            late_send_q    <= apb_pwdata[CLASS_LATE_SEND_BIT];
          end
        end
      end

      // Counters
      assign flushed_sum = SUM_W'(intake_flushed[c]) + SUM_W'(queue_flushed[c])
                         + SUM_W'(release_flushed[c]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          released_q      <= '0;
          released_late_q <= '0;
          dropped_late_q  <= '0;
          flushed_q       <= '0;
        end else begin
          released_q      <= counted(released_q, COUNTER_W'(req_evt.released[c]));
          released_late_q <= counted(released_late_q, COUNTER_W'(req_evt.released_late[c]));
          dropped_late_q  <= counted(dropped_late_q, COUNTER_W'(req_evt.dropped_late[c]));
          flushed_q       <= counted(flushed_q, COUNTER_W'(flushed_sum));
        end
      end

      // Read view
      always_comb begin
        class_read[c] = '0;
        case (class_register)
          CLASS_OPEN_ADVANCE:  class_read[c] = open_advance_q;
          CLASS_CLOSE_ADVANCE: class_read[c] = close_advance_q;
          CLASS_CFG: begin
            class_read[c][CLASS_ENABLE_BIT]    = class_enable_q;
            class_read[c][CLASS_LATE_SEND_BIT] = late_send_q;
          end
          CLASS_LEVEL:         class_read[c] = APB_DATA_W'(queue_level[c]);
          CLASS_RELEASED:      class_read[c] = released_q;
          CLASS_RELEASED_LATE: class_read[c] = released_late_q;
          CLASS_DROPPED_LATE:  class_read[c] = dropped_late_q;
          CLASS_FLUSHED:       class_read[c] = flushed_q;
          default:             class_read[c] = '0;
        endcase
      end

      assign class_enable[c]  = class_enable_q;
      assign late_send[c]     = late_send_q;
      assign open_advance[c]  = open_advance_q;
      assign close_advance[c] = close_advance_q;
    end else begin : g_absent
      assign class_enable[c]  = 1'b0;
      assign late_send[c]     = 1'b0;
      assign open_advance[c]  = '0;
      assign close_advance[c] = '0;
      assign class_read[c]    = '0;
    end
  end

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  always_comb begin
    ctrl               = '0;
    ctrl.enable        = enable_q;
    ctrl.flush         = flush_q;
    ctrl.resync        = resync_q;
    ctrl.pps_delay     = pps_delay_q;
    ctrl.frame_offset  = frame_offset_q;
    ctrl.pps_tolerance = pps_tolerance_q;
    ctrl.class_enable  = class_enable;
    ctrl.late_send     = late_send;
    ctrl.open_advance  = open_advance;
    ctrl.close_advance = close_advance;
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  // The read mux is registered in the first access cycle, the read's wait state
  logic [APB_DATA_W-1:0] global_read;
  logic [APB_DATA_W-1:0] register_read;
  logic [APB_DATA_W-1:0] read_q;

  always_comb begin
    global_read = '0;
    case (word)
      WORD_ID:            global_read = TXW_ID;
      WORD_VERSION:       global_read = TXW_VERSION;
      WORD_CTRL:          global_read[CTRL_ENABLE_BIT] = enable_q;
      WORD_STATUS: begin
        global_read[STATUS_LOCKED_BIT]           = now_time.locked;
        global_read[STATUS_HOLDOVER_BIT]         = now_time.holdover;
        global_read[STATUS_IDLE_BIT]             = idle;
        global_read[STATUS_STICKY_LSB+:STICKY_W] = sticky_q;
      end
      WORD_IRQ_ENABLE:    global_read[STATUS_STICKY_LSB+:STICKY_W] = irq_enable_q;
      WORD_PPS_DELAY:     global_read = pps_delay_q;
      WORD_FRAME_OFFSET:  global_read = APB_DATA_W'(frame_offset_q);
      WORD_PPS_TOLERANCE: global_read = pps_tolerance_q;
      WORD_PPS_ERROR:     global_read = pps_error_q;
      WORD_TIME_LO:       global_read = time_lo;
      WORD_TIME_HI:       global_read = time_hi_q;
      WORD_INFO: begin
        global_read[INFO_CLASSES_LSB+:BYTE_W]     = BYTE_W'(CFG.num_classes);
        global_read[INFO_DEPTH_LSB+:INFO_DEPTH_W] = INFO_DEPTH_W'(CFG.queue_depth);
      end
      WORD_DROP_INVALID:  global_read = drop_invalid_q;
      WORD_DROP_ORDER:    global_read = drop_order_q;
      WORD_DROP_UNLOCKED: global_read = drop_unlocked_q;
      default:            global_read = '0;
    endcase
  end

  always_comb begin
    register_read = '0;
    if (hit_global) begin
      register_read = global_read;
    end
    if (hit_class) begin
      register_read = class_read[class_index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else begin
      read_q <= read_capture ? register_read : '0;
    end
  end

  assign apb_prdata = read_q;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused_inputs;

  assign unused_inputs = ^{
          apb_pprot,
          apb_paddr[1:0],
          now_time.flush,
          req_evt,
          intake_flushed,
          queue_flushed,
          release_flushed,
          queue_level
        };

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Checks start at the first reset, because a simulator may clock the
  // random start state before it.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  initial begin
    assert (CFG.num_classes >= 1 && CFG.num_classes <= MAX_CLASSES)
    else $fatal(1, "num_classes must be 1 to %0d", MAX_CLASSES);
    assert (CFG.queue_depth < (1 << INFO_DEPTH_W))
    else $fatal(1, "queue_depth must fit in INFO.DEPTH");
  end

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("APB setup phase not followed by an access phase");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $rose(
      apb_penable
  ) |-> $past(
      apb_psel && !apb_penable
  ))
  else $error("PENABLE raised without a setup phase");

  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) apb_penable |-> apb_psel)
  else $error("PENABLE without PSEL");

  a_hold_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    access && !apb_pready |=> access && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ))
  else $error("APB request changed while waiting");

  a_write_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    access && apb_pwrite |-> apb_pready)
  else $error("write took a wait state");

  a_read_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    read_capture |-> !apb_pready ##1 apb_pready)
  else $error("read did not take exactly one wait state");

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) apb_pready |-> access)
  else $error("PREADY outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) apb_pslverr |-> apb_pready)
  else $error("PSLVERR without PREADY");

  a_data_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !(apb_pready && !apb_pwrite) |-> apb_prdata == '0)
  else $error("read data outside a completing read");

  a_resync_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) resync_q |=> !resync_q)
  else $error("RESYNC pulse longer than one cycle");

  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) flush_q |=> !flush_q)
  else $error("FLUSH pulse longer than one cycle");

  a_irq_matches_status :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    irq == |(sticky_q & irq_enable_q))
  else $error("irq differs from enabled status bits");

  a_one_beat_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(
      {req_evt.released, req_evt.released_late}
  ))
  else $error("more than one release counted in a cycle");

  a_no_absent_class_events :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    ((req_evt.released | req_evt.released_late | req_evt.dropped_late) & ~PRESENT) == '0)
  else $error("event of a class at or above num_classes");

  for (genvar c = CLASSES; c < MAX_CLASSES; c++) begin : g_absent_check
    a_no_absent_flush :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      intake_flushed[c] == '0 && queue_flushed[c] == '0 && release_flushed[c] == '0)
    else $error("flush count of a class at or above num_classes");
  end
`endif

endmodule
