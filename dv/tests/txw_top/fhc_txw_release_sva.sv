// =============================================================================
// fhc_txw_release_sva.sv : release order, count and time checker
// =============================================================================

module fhc_txw_release_sva
  import fhc_txw_pkg::*;
#(
    parameter fhc_txw_cfg_t CFG     = FHC_TXW_CFG_DEFAULT,
    parameter int unsigned  LEVEL_W = $clog2(CFG.queue_depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Registers, time and flush
    input txw_ctrl_t      ctrl,
    input txw_time_t      now_time,
    input txw_timer_evt_t timer_evt,
    input logic           flush,

    // Class queues
    input logic             [MAX_CLASSES-1:0]              push,
    input txw_entry_t                                      push_entry,
    input logic             [MAX_CLASSES-1:0][LEVEL_W-1:0] queue_level,
    input txw_flush_count_t                                queue_flushed,

    // Release events and stream
    input logic [MAX_CLASSES-1:0] released,
    input logic [MAX_CLASSES-1:0] released_late,
    input logic [MAX_CLASSES-1:0] dropped_late,
    input logic                   m_axis_rel_tvalid,
    input logic                   m_axis_rel_tready,
    input logic [REQ_DATA_W-1:0]  m_axis_rel_tdata,
    input logic [REL_USER_W-1:0]  m_axis_rel_tuser
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam longint unsigned PERIOD = sfn_period(CFG);
  localparam longint unsigned HALF   = PERIOD / 2;
  localparam int unsigned     RING   = 128;
  localparam int unsigned     RING_W = $clog2(RING);
  // verilog_format: on

  // (now - x) mod P is below P/2
  function automatic logic reached(input logic [TIME_W-1:0] x, input logic [TIME_W-1:0] now);
    longint unsigned distance;
    distance = (now >= x) ? longint'(now) - longint'(x) : longint'(now) + PERIOD - longint'(x);
    return distance < HALF;
  endfunction

  // Checks start at the first reset, because a simulator may clock the
  // random start state before it.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  // ===========================================================================
  // Stream observation
  // ===========================================================================

  txw_req_t shown;
  logic     taken;
  logic     held_q;
  logic     presented;
  logic     enable_q;
  logic     locked_q;

  assign shown     = txw_req_t'(m_axis_rel_tdata);
  assign taken     = m_axis_rel_tvalid & m_axis_rel_tready;
  assign presented = m_axis_rel_tvalid & ~held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= 1'b0;
      enable_q <= 1'b0;
      locked_q <= 1'b0;
    end else begin
      held_q   <= m_axis_rel_tvalid & ~m_axis_rel_tready;
      enable_q <= ctrl.enable;
      locked_q <= now_time.locked;
    end
  end

  // ===========================================================================
  // Class scoreboards
  // ===========================================================================

  // Each class keeps its pushed entries in a ring, indexed by free-running
  // push and exit counts. An exit is a presentation, a late drop or a flush,
  // and within a cycle the beat presented was popped before a drop.
  logic [MAX_CLASSES-1:0][31:0] pushed_q;
  logic [MAX_CLASSES-1:0][31:0] left_q;
  logic [MAX_CLASSES-1:0][31:0] flush_due_q;
  logic [MAX_CLASSES-1:0][31:0] balance_q;
  txw_entry_t                   ring_q     [MAX_CLASSES][RING];

  logic [MAX_CLASSES-1:0]       shown_here;
  logic [MAX_CLASSES-1:0][31:0] after_shown;
  logic [MAX_CLASSES-1:0][31:0] after_drop;
  logic [MAX_CLASSES-1:0][31:0] held;
  txw_entry_t                   oldest;
  logic                         oldest_known;

  always_comb begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      shown_here[c]  = presented && 32'(shown.class_id) == c;
      after_shown[c] = left_q[c] + 32'(shown_here[c]);
      after_drop[c]  = after_shown[c] + 32'(dropped_late[c]);
      held[c]        = 32'(queue_level[c]) + 32'(m_axis_rel_tvalid && 32'(shown.class_id) == c);
    end
    oldest       = ring_q[shown.class_id][RING_W'(left_q[shown.class_id])];
    oldest_known = left_q[shown.class_id] != pushed_q[shown.class_id];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q    <= '0;
      left_q      <= '0;
      flush_due_q <= '0;
      balance_q   <= '0;
    end else begin
      for (int c = 0; c < MAX_CLASSES; c++) begin
        pushed_q[c]    <= pushed_q[c] + 32'(push[c]);
        left_q[c]      <= flush ? pushed_q[c] : after_drop[c];
        flush_due_q[c] <= flush ? pushed_q[c] - after_drop[c] : '0;
        balance_q[c]   <= balance_q[c] + 32'(push[c]) - 32'(released[c]) - 32'(released_late[c])
                        - 32'(dropped_late[c]) - 32'(queue_flushed[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      if (push[c]) begin
        ring_q[c][RING_W'(pushed_q[c])] <= push_entry;
      end
    end
  end

  // ===========================================================================
  // Assertions: order and counts
  // ===========================================================================

  // Each class presents its oldest request not dropped or flushed
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    presented |-> oldest_known && shown == oldest.req)
  else $error("release out of order, duplicated or never pushed (class %0d)", $sampled(shown.class_id));

  a_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_rel_tvalid && !m_axis_rel_tready |=> m_axis_rel_tvalid && $stable(
      m_axis_rel_tdata
  ) && $stable(
      m_axis_rel_tuser
  ))
  else $error("release beat changed while held");

  for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_class
    a_drop_held :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      dropped_late[c] |-> after_shown[c] != pushed_q[c])
    else $error("late drop with no request of class %0d held", c);

    a_flush_count :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      32'(queue_flushed[c]) == flush_due_q[c])
    else $error("class %0d flushed %0d requests, %0d held", c, $sampled(queue_flushed[c]),
                $sampled(flush_due_q[c]));

    a_release_count :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      released[c] == (taken && 32'(shown.class_id) == c && !m_axis_rel_tuser[0])
      && released_late[c] == (taken && 32'(shown.class_id) == c && m_axis_rel_tuser[0]))
    else $error("release of class %0d counted in the wrong counter", c);

    // pushed = released + released late + dropped late + flushed + held
    a_balance :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      balance_q[c] - 32'(queue_flushed[c]) == held[c])
    else $error("class %0d balance broken: %0d counted in, %0d held", c,
                $sampled(balance_q[c] - 32'(queue_flushed[c])), $sampled(held[c]));

    a_ring_room :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      pushed_q[c] - left_q[c] < RING)
    else $error("more requests of class %0d held than the checker keeps", c);
  end

  // ===========================================================================
  // Assertions: release time
  // ===========================================================================

  // A flush cycle may present a request chosen in the cycle before, so a
  // beat presented in the alignment cycle of a time jump is judged on the
  // old time line and the check skips that cycle
  a_never_early :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    presented && oldest_known && !timer_evt.time_jump |-> reached(oldest.open_time, now_time.now))
  else $error("request presented before its open time %0d at %0d", $sampled(oldest.open_time),
              $sampled(now_time.now));

  // Nothing new after LOCKED or ENABLE is seen clear
  a_present_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    presented |-> enable_q && locked_q)
  else $error("request presented after LOCKED or ENABLE was clear");

endmodule

bind fhc_txw_top fhc_txw_release_sva #(
    .CFG(CFG)
) u_release_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl             (ctrl),
    .now_time         (now_time),
    .timer_evt        (timer_evt),
    .flush            (flush),
    .push             (push),
    .push_entry       (push_entry),
    .queue_level      (queue_level),
    .queue_flushed    (queue_flushed),
    .released         (released),
    .released_late    (released_late),
    .dropped_late     (dropped_late),
    .m_axis_rel_tvalid(m_axis_rel_tvalid),
    .m_axis_rel_tready(m_axis_rel_tready),
    .m_axis_rel_tdata (m_axis_rel_tdata),
    .m_axis_rel_tuser (m_axis_rel_tuser)
);
