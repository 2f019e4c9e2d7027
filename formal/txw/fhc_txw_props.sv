// =============================================================================
// fhc_txw_props.sv : formal harness for the class queues and release
// =============================================================================

module fhc_txw_props
  import fhc_txw_pkg::*;
#(
    parameter int unsigned SYM0_CYCLES = 8,
    parameter int unsigned SYM_CYCLES  = 8,
    parameter int unsigned SFN_FRAMES  = 1,
    parameter int unsigned NUM_CLASSES = 2,
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned COUNT_W     = 4,
    parameter bit          FREE_TIMES  = 1'b0,
    parameter bit          FREE_POPS   = 1'b0
) (
    input logic clk,

    // Pushes from the intake
    input logic                   push_valid,
    input logic [    CLASS_W-1:0] push_class,
    input logic [     TIME_W-1:0] push_open,
    input logic [     TIME_W-1:0] push_close,
    input txw_req_t               push_rest,

    // Choice of the watched request
    input logic                   watch_pick,

    // Registers
    input logic                   enable,
    input logic [MAX_CLASSES-1:0] late_send,
    input logic                   reg_flush,
    input logic                   resync,

    // Timer loads at an alignment cycle
    input logic                   align,
    input logic [     TIME_W-1:0] align_time,

    // Times shown to the release in place of the real ones
    input logic [MAX_CLASSES-1:0][TIME_W-1:0] free_head_open,
    input logic [MAX_CLASSES-1:0][TIME_W-1:0] free_head_close,
    input logic [MAX_CLASSES-1:0][TIME_W-1:0] free_next_open,
    input logic [MAX_CLASSES-1:0][TIME_W-1:0] free_next_close,
    input logic [     TIME_W-1:0]             free_now,

    // Queue pops in place of the release's
    input logic [MAX_CLASSES-1:0] free_pop,

    // Release stream
    input logic m_axis_rel_tready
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
  localparam int unsigned     LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam longint unsigned PERIOD  = sfn_period(CFG);
  localparam longint unsigned HALF    = PERIOD / 2;

  localparam logic [TIME_W-1:0] LAST_TIME = TIME_W'(PERIOD - 1);
  localparam logic [TIME_W-1:0] HALF_TIME = TIME_W'(HALF);
  // verilog_format: on

  // (now - x) mod P is below P/2
  function automatic logic reached(input logic [TIME_W-1:0] x, input logic [TIME_W-1:0] now);
    logic [TIME_W:0] distance;
    distance = (now >= x) ? {1'b0, now} - {1'b0, x} : {1'b0, now} + (TIME_W + 1)'(PERIOD) - {1'b0, x};
    return distance < (TIME_W + 1)'(HALF);
  endfunction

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

  // A load while locked is a time jump and flushes in the loaded cycle. A
  // load while unlocked, or together with a RESYNC, relocks without a flush.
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
    ctrl.enable        = enable;
    ctrl.flush         = reg_flush;
    ctrl.resync        = resync;
    ctrl.late_send     = late_send;

    now_time           = '0;
    now_time.locked    = locked;
    now_time.flush     = resync | jump_q;
    now_time.now       = FREE_TIMES ? free_now : now_q;
  end

  // ===========================================================================
  // Pushes
  // ===========================================================================

  // One request, chosen freely, carries a mark in payload bit 0 and is
  // followed to its exit. Every other request is pushed unmarked.
  logic                   watch_start;
  logic [MAX_CLASSES-1:0] push;
  txw_entry_t             push_entry;

  always_comb begin
    push = '0;
    push[push_class] = push_valid;

    push_entry                = '0;
    push_entry.req            = push_rest;
    push_entry.req.class_id   = push_class;
    push_entry.req.payload[0] = watch_start;
    push_entry.open_time      = push_open;
    push_entry.close_time     = push_close;
  end

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  logic       [MAX_CLASSES-1:0]              queue_full;
  logic       [MAX_CLASSES-1:0][LEVEL_W-1:0] queue_level;
  txw_flush_count_t                          queue_flushed;
  logic       [MAX_CLASSES-1:0]              head_valid;
  txw_entry_t [MAX_CLASSES-1:0]              head;
  logic       [MAX_CLASSES-1:0]              next_valid;
  txw_entry_t [MAX_CLASSES-1:0]              next_entry;
  logic       [MAX_CLASSES-1:0]              pop;
  logic       [MAX_CLASSES-1:0]              queue_pop;

  logic                                      m_axis_rel_tvalid;
  logic       [REQ_DATA_W-1:0]               m_axis_rel_tdata;
  logic       [REL_USER_W-1:0]               m_axis_rel_tuser;
  logic       [MAX_CLASSES-1:0]              released;
  logic       [MAX_CLASSES-1:0]              released_late;
  logic       [MAX_CLASSES-1:0]              dropped_late;
  txw_flush_count_t                          release_flushed;
  logic                                      release_busy;

  for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_class
    if (c < NUM_CLASSES) begin : g_queue
      fhc_txw_queue #(
          .CFG    (CFG),
          .entry_t(txw_entry_t)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (push[c]),
          .push_entry(push_entry),
          .full      (queue_full[c]),
          .level     (queue_level[c]),
          .flush     (flush),
          .flushed   (queue_flushed[c]),
          .head_valid(head_valid[c]),
          .head      (head[c]),
          .next_valid(next_valid[c]),
          .next_entry(next_entry[c]),
          .pop       (queue_pop[c])
      );
    end else begin : g_absent
      assign queue_full[c]    = 1'b1;
      assign queue_level[c]   = '0;
      assign queue_flushed[c] = '0;
      assign head_valid[c]    = 1'b0;
      assign head[c]          = '0;
      assign next_valid[c]    = 1'b0;
      assign next_entry[c]    = '0;
    end
  end

  // With FREE_POPS the queues take any legal pops and the release is left
  // without effect, for proofs of the queues alone.
  assign queue_pop = FREE_POPS ? free_pop : pop;

  // With FREE_TIMES the release sees any time and any window times, even
  // ones that change while a request waits, so order and counts proved
  // that way hold for every time line.
  txw_entry_t [MAX_CLASSES-1:0] head_seen;
  txw_entry_t [MAX_CLASSES-1:0] next_seen;

  always_comb begin
    head_seen = head;
    next_seen = next_entry;
    if (FREE_TIMES) begin
      for (int c = 0; c < MAX_CLASSES; c++) begin
        head_seen[c].open_time  = free_head_open[c];
        head_seen[c].close_time = free_head_close[c];
        next_seen[c].open_time  = free_next_open[c];
        next_seen[c].close_time = free_next_close[c];
      end
    end
  end

  fhc_txw_release #(
      .CFG    (CFG),
      .req_t  (txw_req_t),
      .entry_t(txw_entry_t)
  ) u_release (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl             (ctrl),
      .now_time         (now_time),
      .flush            (flush),
      .head_valid       (head_valid),
      .head             (head_seen),
      .next_valid       (next_valid),
      .next_entry       (next_seen),
      .pop              (pop),
      .m_axis_rel_tvalid(m_axis_rel_tvalid),
      .m_axis_rel_tready(m_axis_rel_tready),
      .m_axis_rel_tdata (m_axis_rel_tdata),
      .m_axis_rel_tuser (m_axis_rel_tuser),
      .released         (released),
      .released_late    (released_late),
      .dropped_late     (dropped_late),
      .flushed          (release_flushed),
      .busy             (release_busy)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The intake pushes one accepted request at a time, only into a queue with
  // room, never in a flush cycle and only while locked, because a request
  // transferred before a RESYNC is flushed at the intake.
  logic [TIME_W-1:0] window_span;

  assign window_span = (push_close >= push_open) ? push_close - push_open
                                                 : push_close + TIME_W'(PERIOD) - push_open;

  always_comb begin
    assume (align_time <= LAST_TIME);
    if (FREE_POPS) begin
      assume ((free_pop & ~head_valid) == '0);
      assume (!flush || free_pop == '0);
    end
    if (push_valid) begin
      assume (32'(push_class) < NUM_CLASSES);
      assume (!queue_full[push_class]);
      assume (locked && !flush);
      assume (push_open <= LAST_TIME && push_close <= LAST_TIME);
      // Both advances below P/2 never put the close exactly P/2 after the open
      assume (window_span != HALF_TIME);
    end
  end

  // ===========================================================================
  // Stream observation
  // ===========================================================================

  txw_req_t              shown;
  txw_req_t              shown_q;
  logic [REL_USER_W-1:0] user_q;
  logic                  taken;
  logic                  taken_q;
  logic                  held_q;
  logic                  presented;
  logic                  enable_q;
  logic                  locked_seen_q;

  assign shown     = txw_req_t'(m_axis_rel_tdata);
  assign taken     = m_axis_rel_tvalid & m_axis_rel_tready;
  assign presented = m_axis_rel_tvalid & ~held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q        <= 1'b0;
      taken_q       <= 1'b0;
      enable_q      <= 1'b0;
      locked_seen_q <= 1'b0;
    end else begin
      held_q        <= m_axis_rel_tvalid & ~m_axis_rel_tready;
      taken_q       <= taken;
      enable_q      <= enable;
      locked_seen_q <= locked;
    end
    shown_q <= shown;
    user_q  <= m_axis_rel_tuser;
  end

  // ===========================================================================
  // Class counts
  // ===========================================================================

  // Per class: requests pushed and not yet presented, dropped or flushed, the
  // flush count due next cycle, and pushes less every counted exit. Within a
  // cycle the beat presented was popped first, then a late head is dropped.
  logic [MAX_CLASSES-1:0][COUNT_W-1:0] queued_q;
  logic [MAX_CLASSES-1:0][COUNT_W-1:0] flush_due_q;
  logic [MAX_CLASSES-1:0][COUNT_W-1:0] balance_q;

  logic [MAX_CLASSES-1:0]              shown_here;
  logic [MAX_CLASSES-1:0][COUNT_W-1:0] after_shown;
  logic [MAX_CLASSES-1:0][COUNT_W-1:0] after_drop;
  logic [MAX_CLASSES-1:0][COUNT_W-1:0] held;

  always_comb begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      shown_here[c]  = presented && 32'(shown.class_id) == c;
      after_shown[c] = queued_q[c] - COUNT_W'(shown_here[c]);
      after_drop[c]  = after_shown[c] - COUNT_W'(dropped_late[c]);
      held[c]        = COUNT_W'(queue_level[c])
                     + COUNT_W'(m_axis_rel_tvalid && 32'(shown.class_id) == c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q    <= '0;
      flush_due_q <= '0;
      balance_q   <= '0;
    end else begin
      for (int c = 0; c < MAX_CLASSES; c++) begin
        queued_q[c]    <= (flush ? '0 : after_drop[c]) + COUNT_W'(push[c]);
        flush_due_q[c] <= flush ? after_drop[c] : '0;
        balance_q[c]   <= balance_q[c] + COUNT_W'(push[c]) - COUNT_W'(released[c])
                        - COUNT_W'(released_late[c]) - COUNT_W'(dropped_late[c])
                        - COUNT_W'(queue_flushed[c]);
      end
    end
  end

  // ===========================================================================
  // Watched request
  // ===========================================================================

  // ahead counts the requests of its class that must leave before it
  logic               watch_queued_q;
  logic               watch_shown_q;
  logic               watch_done_q;
  logic [CLASS_W-1:0] watch_class_q;
  logic [COUNT_W-1:0] watch_ahead_q;
  logic [ TIME_W-1:0] watch_open_q;

  logic               watch_due;
  logic               watch_presented;
  logic [COUNT_W-1:0] ahead_after_shown;
  logic               watch_dropped;
  logic               watch_flushed;
  logic               marked;

  assign watch_start = push_valid && watch_pick && !watch_queued_q && !watch_shown_q
                    && !watch_done_q;

  assign marked            = shown.payload[0];
  assign watch_due         = watch_queued_q && watch_ahead_q == '0;
  assign watch_presented   = watch_due && shown_here[watch_class_q];
  assign ahead_after_shown = watch_ahead_q - COUNT_W'(shown_here[watch_class_q] && !watch_due);
  assign watch_dropped     = watch_queued_q && !watch_presented && dropped_late[watch_class_q]
                          && ahead_after_shown == '0;
  assign watch_flushed     = watch_queued_q && !watch_presented && flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_queued_q <= 1'b0;
      watch_shown_q  <= 1'b0;
      watch_done_q   <= 1'b0;
    end else begin
      if (watch_start) begin
        watch_queued_q <= 1'b1;
      end else if (watch_presented || watch_dropped || watch_flushed) begin
        watch_queued_q <= 1'b0;
      end
      if (taken) begin
        watch_shown_q <= 1'b0;
      end else if (watch_presented) begin
        watch_shown_q <= 1'b1;
      end
      if (watch_dropped || watch_flushed || ((watch_shown_q || watch_presented) && taken)) begin
        watch_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_class_q <= push_class;
      watch_ahead_q <= flush ? '0 : after_drop[push_class];
      watch_open_q  <= push_open;
    end else if (watch_queued_q) begin
      watch_ahead_q <= ahead_after_shown - COUNT_W'(dropped_late[watch_class_q]
                                                    && ahead_after_shown != '0);
    end
  end

  // ===========================================================================
  // Assertions: order and accounting
  // ===========================================================================

  // The marked request is presented exactly when every request of its class
  // pushed before it has left, and only once
  a_order :
  assert property (@(posedge clk) !rst_n || !presented || marked == watch_presented);

  a_present_held :
  assert property (@(posedge clk) !rst_n || !presented || queued_q[shown.class_id] != '0);

  a_hold_stable :
  assert property (@(posedge clk)
    !rst_n || !held_q || (m_axis_rel_tvalid && shown == shown_q && m_axis_rel_tuser == user_q));

  a_shown_marked :
  assert property (@(posedge clk) !rst_n || !m_axis_rel_tvalid || marked == (watch_shown_q || watch_presented));

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_count
    a_drop_held :
    assert property (@(posedge clk) !rst_n || !dropped_late[c] || after_shown[c] != '0);

    a_flush_count :
    assert property (@(posedge clk) !rst_n || COUNT_W'(queue_flushed[c]) == flush_due_q[c]
                                    && 32'(queue_flushed[c]) <= QUEUE_DEPTH);

    // Exits are counted in the class and with the flag of their beat
    a_release_count :
    assert property (@(posedge clk)
      !rst_n || (released[c] == (taken && 32'(shown.class_id) == c && !m_axis_rel_tuser[0])
              && released_late[c] == (taken && 32'(shown.class_id) == c && m_axis_rel_tuser[0])));

    // pushed = released + released late + dropped late + flushed + held
    a_balance :
    assert property (@(posedge clk)
      !rst_n || balance_q[c] - COUNT_W'(queue_flushed[c]) == held[c]);

    a_level :
    assert property (@(posedge clk) !rst_n || COUNT_W'(queue_level[c]) == after_shown[c]);

    // The heads seen by the release carry the mark where the count says
    h_head_marked :
    assert property (@(posedge clk)
      !rst_n || !head_valid[c] || head[c].req.payload[0]
          == (watch_queued_q && !watch_presented && 32'(watch_class_q) == c
              && ahead_after_shown == '0));

    h_next_marked :
    assert property (@(posedge clk)
      !rst_n || !next_valid[c] || next_entry[c].req.payload[0]
          == (watch_queued_q && !watch_presented && 32'(watch_class_q) == c
              && ahead_after_shown == COUNT_W'(1)));

    h_head_open :
    assert property (@(posedge clk)
      !rst_n || !head_valid[c] || !head[c].req.payload[0] || head[c].open_time == watch_open_q);

    h_next_open :
    assert property (@(posedge clk)
      !rst_n || !next_valid[c] || !next_entry[c].req.payload[0]
          || next_entry[c].open_time == watch_open_q);
  end

  for (genvar c = NUM_CLASSES; c < MAX_CLASSES; c++) begin : g_absent_check
    a_absent_quiet :
    assert property (@(posedge clk)
      !rst_n || !(shown_here[c] || released[c] || released_late[c] || dropped_late[c]));
  end

  // ===========================================================================
  // Assertions: release time
  // ===========================================================================

  a_time_range :
  assert property (@(posedge clk)
    !rst_n || (now_q <= LAST_TIME && (!(watch_queued_q || watch_shown_q) || watch_open_q <= LAST_TIME)));

  // A flush cycle may present a request chosen in the cycle before, so a
  // beat presented in the alignment cycle of a time jump is judged on the
  // old time line and the check skips that cycle
  a_never_early :
  assert property (@(posedge clk)
    !rst_n || !presented || !marked || jump_q || reached(watch_open_q, now_q));

  // Nothing new after LOCKED or ENABLE is seen clear
  a_present_enabled :
  assert property (@(posedge clk) !rst_n || !presented || (enable_q && locked_seen_q));

  // ===========================================================================
  // Covers
  // ===========================================================================

  c_at_opening :
  cover property (@(posedge clk) rst_n && presented && marked && watch_open_q == now_q
                                 && !m_axis_rel_tuser[0]);

  c_behind_two :
  cover property (@(posedge clk) rst_n && presented && marked && taken_q && held_q == 1'b0
                                 && shown_q.class_id == shown.class_id);

  c_late_sent :
  cover property (@(posedge clk) rst_n && presented && marked && m_axis_rel_tuser[0]);

  c_watch_dropped :
  cover property (@(posedge clk) rst_n && watch_dropped && watch_class_q == 2'd1);

  c_watch_flushed :
  cover property (@(posedge clk) rst_n && watch_flushed && watch_ahead_q != '0);

  c_flushed_many :
  cover property (@(posedge clk) rst_n && queue_flushed[0] >= FLUSH_COUNT_W'(3));

  c_full_queue :
  cover property (@(posedge clk) rst_n && queue_full[1] && presented);

  c_open_past_wrap :
  cover property (@(posedge clk) rst_n && presented && marked && watch_open_q > now_q);

  c_present_in_jump :
  cover property (@(posedge clk) rst_n && presented && jump_q);

endmodule
