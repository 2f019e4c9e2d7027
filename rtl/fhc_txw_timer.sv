// =============================================================================
// fhc_txw_timer.sv : air-interface time aligned to PPS
// =============================================================================

module fhc_txw_timer
  import fhc_txw_pkg::*;
#(
    parameter fhc_txw_cfg_t CFG = FHC_TXW_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Time reference
    input logic                  pps,
    // verilator lint_off UNUSEDSIGNAL
    input logic      [TAI_W-1:0] tai_seconds,
    input txw_ctrl_t             ctrl,
    // verilator lint_on UNUSEDSIGNAL
    input logic                  resync_next,

    // Time and events to the other units
    output txw_time_t      now_time,
    output txw_timer_evt_t timer_evt,

    // Air-interface time
    output logic                  sym_tick,
    output logic                  time_valid,
    output logic [   FRAME_W-1:0] time_frame,
    output logic [SUBFRAME_W-1:0] time_subframe,
    output logic                  time_slot,
    output logic [  SYMBOL_W-1:0] time_symbol
);

  // ===========================================================================
  // Sizes and periods
  // ===========================================================================

  // verilog_format: off
  localparam longint unsigned FRAMES_PER_SECOND = longint'(CFG.frames_per_second);
  localparam longint unsigned FRAME_CYCLES      = frame_cycles(CFG);
  localparam longint unsigned SECOND_CYCLES     = second_cycles(CFG);
  localparam longint unsigned PERIOD            = sfn_period(CFG);
  localparam longint unsigned HALF_PERIOD       = PERIOD / 2;

  localparam int unsigned COUNT_W = TIME_W + 1;
  localparam int unsigned PHASE_W = TIME_W + 2;

  // Edge E is detected in cycle E + sync_stages - 1 and the countdown starts
  // one cycle later, so the countdown covers the rest of the latency.
  localparam int unsigned LATENCY    = 4 + CFG.sync_stages;
  localparam int unsigned COUNT_BIAS = LATENCY - CFG.sync_stages - 1;

  // Phase error lead, in cycles
  localparam int unsigned LOOKAHEAD = 3;

  localparam logic [FRAME_W-1:0]     FRAME_MASK   = FRAME_W'(CFG.sfn_frames - 1);
  localparam logic [SYM_CYCLE_W-1:0] SYM0_LAST    = SYM_CYCLE_W'(CFG.sym0_cycles - 1);
  localparam logic [SYM_CYCLE_W-1:0] SYM_LAST     = SYM_CYCLE_W'(CFG.sym_cycles - 1);
  localparam logic [SYMBOL_W-1:0]    SYMBOL_END   = SYMBOL_W'(SYMBOLS - 1);
  localparam logic [SUBFRAME_W-1:0]  SUBFRAME_END = SUBFRAME_W'(SUBFRAMES - 1);
  localparam logic [TIME_W-1:0]      TIME_END     = TIME_W'(PERIOD - 1);

  localparam logic signed [PHASE_W-1:0] PERIOD_S    = PHASE_W'(PERIOD);
  localparam logic signed [PHASE_W-1:0] HALF_S      = PHASE_W'(HALF_PERIOD);
  localparam logic signed [PHASE_W-1:0] UPPER_S     = PHASE_W'(PERIOD - HALF_PERIOD);
  localparam logic signed [PHASE_W-1:0] LOOKAHEAD_S = PHASE_W'(LOOKAHEAD);
  localparam logic [COUNT_W-1:0]        SECOND_C    = COUNT_W'(SECOND_CYCLES);
  // verilog_format: on

  // Constant multiply by shifts and adds
  function automatic logic [TIME_W-1:0] times_constant(input logic [FRAME_W-1:0] value,
                                                       input longint unsigned factor);
    logic [TIME_W-1:0] sum;
    sum = '0;
    for (int b = 0; b < TIME_W; b++) begin
      if (factor[b]) begin
        sum += TIME_W'(value) << b;
      end
    end
    return sum;
  endfunction

  // ===========================================================================
  // PPS edge
  // ===========================================================================

  // The chain and the previous sample reset high, so a PPS that is high when
  // reset ends must be seen low before it can make an edge.
  logic pps_sync;
  logic pps_prev_q;
  logic pps_edge;

  fhc_sync #(
      .STAGES     (CFG.sync_stages),
      .RESET_VALUE(1'b1)
  ) u_pps_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(pps),
      .sync_out(pps_sync)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_prev_q <= 1'b1;
    end else begin
      pps_prev_q <= pps_sync;
    end
  end

  assign pps_edge = pps_sync & ~pps_prev_q;

  // ===========================================================================
  // Frame of the edge
  // ===========================================================================

  // The seconds bus is held stable around the edge, so the frame is formed
  // from the port and registered at edge E + sync_stages.
  logic [FRAME_W-1:0] second_frames;
  logic [FRAME_W-1:0] edge_frame;
  logic [FRAME_W-1:0] align_frame_q;
  logic [ TIME_W-1:0] align_time_q;

  assign second_frames = FRAME_W'(times_constant(tai_seconds[FRAME_W-1:0], FRAMES_PER_SECOND));
  assign edge_frame    = (second_frames + ctrl.frame_offset) & FRAME_MASK;

  always_ff @(posedge clk) begin
    if (pps_edge) begin
      align_frame_q <= edge_frame;
    end
    align_time_q <= times_constant(align_frame_q, FRAME_CYCLES);
  end

  // ===========================================================================
  // Delay countdown
  // ===========================================================================

  // A later edge restarts the countdown, also from the cycle before the
  // alignment cycle. The count runs on without an enable, because synthesis
  // folded the enable into the decrement and made it the longest path.
  logic [COUNT_W-1:0] delay_count_q;
  logic [COUNT_W-1:0] count_q;
  logic               counting_q;
  logic               align_next_q;
  logic               align_next;

  // Start value
  always_ff @(posedge clk) begin
    delay_count_q <= COUNT_W'(ctrl.pps_delay) + COUNT_W'(COUNT_BIAS);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      counting_q   <= 1'b0;
      align_next_q <= 1'b0;
    end else begin
      align_next_q <= ~pps_edge & counting_q & (count_q == COUNT_W'(1));
      count_q      <= pps_edge ? delay_count_q : count_q - 1'b1;
      if (pps_edge) begin
        counting_q <= 1'b1;
      end else if (count_q == '0) begin
        counting_q <= 1'b0;
      end
    end
  end

  assign align_next = align_next_q & ~pps_edge;

  // ===========================================================================
  // Phase error
  // ===========================================================================

  logic        [ TIME_W-1:0] now_q;
  logic signed [PHASE_W-1:0] ahead;
  logic signed [PHASE_W-1:0] ahead_up;
  logic signed [PHASE_W-1:0] ahead_down;
  logic signed [PHASE_W-1:0] below_half;
  logic signed [PHASE_W-1:0] above_half;
  logic signed [PHASE_W-1:0] phase;
  logic signed [PHASE_W-1:0] phase_q;
  logic signed [PHASE_W-1:0] tolerance_q;
  logic signed [PHASE_W-1:0] tolerance_neg_q;
  logic                      within_q;
  logic        [ TIME_W-1:0] error_next_q;

  // Stage 1, folded difference at A - 3
  //
  // Each candidate is a three-input sum of its own, so that the adds and the
  // range checks run in parallel.
  assign ahead      = PHASE_W'(now_q) - PHASE_W'(align_time_q) + LOOKAHEAD_S;
  assign ahead_up   = PHASE_W'(now_q) - PHASE_W'(align_time_q) + (LOOKAHEAD_S + PERIOD_S);
  assign ahead_down = PHASE_W'(now_q) - PHASE_W'(align_time_q) + (LOOKAHEAD_S - PERIOD_S);
  assign below_half = PHASE_W'(now_q) - PHASE_W'(align_time_q) + (LOOKAHEAD_S + HALF_S);
  assign above_half = PHASE_W'(now_q) - PHASE_W'(align_time_q) + (LOOKAHEAD_S - UPPER_S);

  always_comb begin
    if (below_half < 0) begin
      phase = ahead_up;
    end else if (above_half >= 0) begin
      phase = ahead_down;
    end else begin
      phase = ahead;
    end
  end

  // Stage 2, tolerance window at A - 2
  always_ff @(posedge clk) begin
    phase_q         <= phase;
    tolerance_q     <= PHASE_W'(ctrl.pps_tolerance);
    tolerance_neg_q <= -PHASE_W'(ctrl.pps_tolerance);
    within_q        <= (phase_q <= tolerance_q) && (phase_q >= tolerance_neg_q);
    error_next_q    <= phase_q[TIME_W-1:0];
  end

  // ===========================================================================
  // Alignment decision
  // ===========================================================================

  // Decided in cycle A - 1. A RESYNC in that cycle makes the alignment a
  // locking one.
  logic locked_q;
  logic relock;
  logic load;
  logic jump;

  assign relock = ~locked_q | ctrl.resync;
  assign load   = align_next & (relock | ~within_q);
  assign jump   = align_next & ~relock & ~within_q;

  // ===========================================================================
  // Time counters
  // ===========================================================================

  logic [SYM_CYCLE_W-1:0] sym_left_q;
  logic [   SYMBOL_W-1:0] symbol_q;
  logic                   slot_q;
  logic [ SUBFRAME_W-1:0] subframe_q;
  logic [    FRAME_W-1:0] frame_q;
  logic                   sym_start_q;

  logic                   sym_end;
  logic                   slot_end;
  logic                   subframe_end;

  assign sym_end      = (sym_left_q == '0);
  assign slot_end     = sym_end & (symbol_q == SYMBOL_END);
  assign subframe_end = slot_end & slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q       <= '0;
      sym_left_q  <= SYM0_LAST;
      symbol_q    <= '0;
      slot_q      <= 1'b0;
      subframe_q  <= '0;
      frame_q     <= '0;
      sym_start_q <= 1'b1;
    end else if (load) begin
      now_q       <= align_time_q;
      sym_left_q  <= SYM0_LAST;
      symbol_q    <= '0;
      slot_q      <= 1'b0;
      subframe_q  <= '0;
      frame_q     <= align_frame_q;
      sym_start_q <= 1'b1;
    end else begin
      now_q       <= (now_q == TIME_END) ? '0 : now_q + 1'b1;
      sym_start_q <= sym_end;
      if (!sym_end) begin
        sym_left_q <= sym_left_q - 1'b1;
      end else if (slot_end) begin
        sym_left_q <= SYM0_LAST;
        symbol_q   <= '0;
        slot_q     <= ~slot_q;
        if (subframe_end) begin
          if (subframe_q == SUBFRAME_END) begin
            subframe_q <= '0;
            frame_q    <= (frame_q + 1'b1) & FRAME_MASK;
          end else begin
            subframe_q <= subframe_q + 1'b1;
          end
        end
      end else begin
        sym_left_q <= SYM_LAST;
        symbol_q   <= symbol_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Lock and holdover
  // ===========================================================================

  logic [COUNT_W-1:0] since_q;
  logic [COUNT_W-1:0] holdover_limit_q;
  logic               holdover_q;
  logic               holdover_enter;
  logic               locked;

  assign locked = locked_q & ~ctrl.resync;

  // Holdover starts one second plus the tolerance plus one cycle after the
  // last alignment cycle, unless an alignment falls in that very cycle.
  assign holdover_enter = locked & ~holdover_q & ~align_next & (since_q >= holdover_limit_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q         <= 1'b0;
      holdover_q       <= 1'b0;
      since_q          <= '0;
      holdover_limit_q <= SECOND_C;
    end else begin
      holdover_limit_q <= SECOND_C + COUNT_W'(ctrl.pps_tolerance);

      if (load) begin
        locked_q <= 1'b1;
      end else if (ctrl.resync) begin
        locked_q <= 1'b0;
      end

      if (align_next || ctrl.resync) begin
        holdover_q <= 1'b0;
      end else if (holdover_enter) begin
        holdover_q <= 1'b1;
      end

      if (align_next) begin
        since_q <= '0;
      end else if (!holdover_q) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  logic              jump_q;
  logic              missing_q;
  logic              error_valid_q;
  logic [TIME_W-1:0] error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jump_q        <= 1'b0;
      missing_q     <= 1'b0;
      error_valid_q <= 1'b0;
    end else begin
      jump_q        <= jump;
      missing_q     <= holdover_enter;
      error_valid_q <= align_next;
    end
  end

  always_ff @(posedge clk) begin
    if (align_next) begin
      error_q <= relock ? '0 : error_next_q;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // A RESYNC takes effect in its own cycle, so it masks the lock and the
  // events of that cycle and forces the flush.
  always_comb begin
    now_time.locked       = locked;
    now_time.holdover     = holdover_q & ~ctrl.resync;
    now_time.flush        = jump_q | ctrl.resync;
    now_time.now          = now_q;
    now_time.frame        = frame_q;
    now_time.subframe     = subframe_q;
    now_time.slot         = slot_q;
    now_time.symbol       = symbol_q;

    timer_evt.time_jump   = jump_q & ~ctrl.resync;
    timer_evt.missing_pps = missing_q & ~ctrl.resync;
    timer_evt.error_valid = error_valid_q & ~ctrl.resync;
    timer_evt.error       = error_q;
  end

  // Each time output leaves a flop of its own. The lock of the next cycle
  // needs the RESYNC write in its access phase, a cycle before the pulse.
  logic valid_next;
  logic time_valid_q;
  logic sym_tick_q;

  assign valid_next = (load | locked) & ~resync_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_valid_q <= 1'b0;
      sym_tick_q   <= 1'b0;
    end else begin
      time_valid_q <= valid_next;
      sym_tick_q   <= valid_next & (load | sym_end);
    end
  end

  assign sym_tick      = sym_tick_q;
  assign time_valid    = time_valid_q;
  assign time_frame    = frame_q;
  assign time_subframe = subframe_q;
  assign time_slot     = slot_q;
  assign time_symbol   = symbol_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (CFG.sync_stages >= 2)
    else $fatal(1, "the PPS synchronizer needs two stages");
    assert (PERIOD < 64'h1_0000_0000 && SECOND_CYCLES <= PERIOD)
    else $fatal(1, "the SFN period must fit in %0d bits and hold a second", TIME_W);
    assert ((CFG.sfn_frames & (CFG.sfn_frames - 1)) == 0 && CFG.sfn_frames <= (1 << FRAME_W))
    else $fatal(1, "sfn_frames must be a power of two up to %0d", 1 << FRAME_W);
    assert (CFG.sym0_cycles >= 1 && CFG.sym_cycles >= 1 && CFG.sym0_cycles < (1 << SYM_CYCLE_W))
    else $fatal(1, "symbol lengths out of range");
    assert (COUNT_BIAS == LOOKAHEAD)
    else $fatal(1, "the phase pipeline must fill the fixed latency");
    assert (LATENCY == PPS_LATENCY - 2 + CFG.sync_stages)
    else $fatal(1, "PPS_LATENCY of the package is for two synchronizer stages");
  end

  // Checks start at the first reset, because a simulator may clock the
  // random start state before it.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  // Linear time rebuilt from the hierarchical counters
  longint unsigned view_time;

  always_comb begin
    longint unsigned sym_length;
    sym_length = (symbol_q == '0) ? longint'(CFG.sym0_cycles) : longint'(CFG.sym_cycles);
    view_time = longint'(frame_q) * FRAME_CYCLES + longint'(subframe_q) * subframe_cycles(CFG) +
        longint'(slot_q) * slot_cycles(CFG) + symbol_start(CFG, int'(symbol_q)) + sym_length - 1 -
        longint'(sym_left_q);
  end

  a_views_agree :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) longint'(now_q) == view_time)
  else $error("linear and hierarchical time disagree");

  a_time_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    longint'(now_q) < PERIOD && symbol_q <= SYMBOL_END && subframe_q <= SUBFRAME_END
        && longint'(frame_q) < longint'(CFG.sfn_frames))
  else $error("time counter out of range");

  a_valid_is_lock :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) time_valid == locked)
  else $error("time_valid differs from the lock");

  a_tick_is_start :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    sym_tick == (sym_start_q && locked))
  else $error("sym_tick differs from the symbol start");

  a_resync_next :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) resync_next |=> ctrl.resync)
  else $error("RESYNC effect cycle not after its access phase");

  a_tick_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sym_tick |-> time_valid)
  else $error("symbol tick while unlocked");

  a_jump_flushes :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    timer_evt.time_jump |-> now_time.flush && timer_evt.error_valid)
  else $error("time jump without flush or phase error");

  a_jump_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) jump_q |=> !jump_q)
  else $error("time jump longer than one cycle");

  a_missing_enters :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) missing_q |-> holdover_q)
  else $error("missing PPS without holdover");

  a_load_locks :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    load |=> locked_q && now_q == $past(
      align_time_q
  ) && frame_q == $past(
      align_frame_q
  ) && sym_start_q)
  else $error("alignment load lost");

  a_holdover_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) holdover_q |-> locked_q)
  else $error("holdover while unlocked");
`endif

endmodule
