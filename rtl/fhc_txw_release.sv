// =============================================================================
// fhc_txw_release.sv : window flags, deadline arbiter and release stream
// =============================================================================

module fhc_txw_release
  import fhc_txw_pkg::*;
#(
    parameter fhc_txw_cfg_t CFG     = FHC_TXW_CFG_DEFAULT,
    parameter type          req_t   = txw_req_t,
    parameter type          entry_t = txw_entry_t
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    input txw_ctrl_t ctrl,
    input txw_time_t now_time,
    // verilator lint_on UNUSEDSIGNAL
    input logic      flush,

    // Class queue heads
    input  logic   [MAX_CLASSES-1:0] head_valid,
    input  entry_t [MAX_CLASSES-1:0] head,
    input  logic   [MAX_CLASSES-1:0] next_valid,
    input  entry_t [MAX_CLASSES-1:0] next_entry,
    output logic   [MAX_CLASSES-1:0] pop,

    // Release stream
    output logic                  m_axis_rel_tvalid,
    input  logic                  m_axis_rel_tready,
    output logic [REQ_DATA_W-1:0] m_axis_rel_tdata,
    output logic [REL_USER_W-1:0] m_axis_rel_tuser,

    // Events
    output logic             [MAX_CLASSES-1:0] released,
    output logic             [MAX_CLASSES-1:0] released_late,
    output logic             [MAX_CLASSES-1:0] dropped_late,
    output txw_flush_count_t                   flushed,
    output logic                               busy
);

  // verilog_format: off
  localparam int unsigned CLASSES = CFG.num_classes;
  localparam int unsigned SUM_W   = TIME_W + 1;
  localparam int unsigned DIFF_W  = TIME_W + 2;

  localparam logic [MAX_CLASSES-1:0] PRESENT = MAX_CLASSES'((1 << CLASSES) - 1);

  localparam longint unsigned PERIOD_CYCLES = sfn_period(CFG);
  localparam longint unsigned HALF_CYCLES   = PERIOD_CYCLES / 2;

  localparam logic [SUM_W-1:0]  PERIOD     = SUM_W'(PERIOD_CYCLES);
  localparam logic [TIME_W-1:0] HALF       = TIME_W'(HALF_CYCLES);
  localparam logic signed [DIFF_W-1:0] HALF_DIFF = DIFF_W'(HALF_CYCLES);

  // Flags are compared two cycles after now is sampled and describe the
  // cycle after the pop, in which the popped request is presented.
  localparam int unsigned AHEAD = 4;

  // Entry views of each class
  localparam int unsigned HEAD_VIEW = 0;
  localparam int unsigned NEXT_VIEW = 1;
  localparam int unsigned VIEWS     = 2;

  localparam int unsigned PAIRS = MAX_CLASSES * (MAX_CLASSES - 1) / 2;
  // verilog_format: on

  // ===========================================================================
  // Modular time helpers
  // ===========================================================================

  function automatic logic [TIME_W-1:0] fold(input logic [SUM_W-1:0] sum);
    return (sum >= PERIOD) ? TIME_W'(sum - PERIOD) : TIME_W'(sum);
  endfunction

  // x lies in the circular span lo .. hi, which wraps past P when wrap is set
  function automatic logic in_span(input logic [TIME_W-1:0] x, input logic [TIME_W-1:0] lo,
                                   input logic [TIME_W-1:0] hi, input logic wrap);
    return wrap ? (x >= lo || x <= hi) : (x >= lo && x <= hi);
  endfunction

  // Close time a is earlier than b: (b - a) mod P in 1 .. P/2 - 1
  function automatic logic earlier(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic signed [DIFF_W-1:0] diff;
    diff = $signed({2'b00, b}) - $signed({2'b00, a});
    return (diff > 0 && diff < HALF_DIFF) || (diff < -HALF_DIFF);
  endfunction

  // Bit of the pair c < d among all pairs, row by row
  function automatic int unsigned pair_index(input int unsigned c, input int unsigned d);
    return c * (2 * MAX_CLASSES - c - 1) / 2 + d - c - 1;
  endfunction

  // ===========================================================================
  // Time continuity
  // ===========================================================================

  // The timer loads now only in a flush cycle or when LOCKED rises, so a
  // value derived from an earlier now holds when neither happened since.
  logic locked_q;
  logic steady;
  logic steady_q;
  logic flags_ok;

  assign steady   = now_time.locked & locked_q & ~flush;
  assign flags_ok = steady & steady_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      steady_q <= 1'b0;
    end else begin
      locked_q <= now_time.locked;
      steady_q <= steady;
    end
  end

  // ===========================================================================
  // Look-ahead time
  // ===========================================================================

  // The span reached by the presentation cycle T = now + 1 of a pop is
  // [T - P/2 + 1, T] for open times and [T - P/2 + 1, T - 1] for close times.
  logic [ SUM_W-1:0] open_sum_q;
  logic [ SUM_W-1:0] close_sum_q;
  logic [ SUM_W-1:0] low_sum_q;
  logic [TIME_W-1:0] open_high_q;
  logic [TIME_W-1:0] close_high_q;
  logic [TIME_W-1:0] low_q;
  logic              open_wrap_q;
  logic              close_wrap_q;

  always_ff @(posedge clk) begin
    open_sum_q  <= SUM_W'(now_time.now) + SUM_W'(AHEAD);
    close_sum_q <= SUM_W'(now_time.now) + SUM_W'(AHEAD - 1);
    low_sum_q   <= SUM_W'(now_time.now) + SUM_W'(HALF) + SUM_W'(AHEAD + 1);
  end

  always_ff @(posedge clk) begin
    open_high_q  <= fold(open_sum_q);
    close_high_q <= fold(close_sum_q);
    low_q        <= fold(low_sum_q);
    open_wrap_q  <= fold(open_sum_q) < HALF - 1;
    close_wrap_q <= fold(close_sum_q) < HALF - 2;
  end

  // ===========================================================================
  // Window flags
  // ===========================================================================

  logic   [VIEWS-1:0][MAX_CLASSES-1:0] view_valid;
  entry_t [VIEWS-1:0][MAX_CLASSES-1:0] view;

  assign view_valid[HEAD_VIEW] = head_valid;
  assign view_valid[NEXT_VIEW] = next_valid;
  assign view[HEAD_VIEW]       = head;
  assign view[NEXT_VIEW]       = next_entry;

  // Per view: open reached and not late, late with open reached, and late
  logic [      VIEWS-1:0][MAX_CLASSES-1:0] on_time_q;
  logic [      VIEWS-1:0][MAX_CLASSES-1:0] late_open_q;
  logic [      VIEWS-1:0][MAX_CLASSES-1:0] late_q;
  logic [MAX_CLASSES-1:0]                  popped_q;

  // Flags of each class's current head, from the view it came from
  logic [MAX_CLASSES-1:0]                  head_on_time;
  logic [MAX_CLASSES-1:0]                  head_late_open;
  logic [MAX_CLASSES-1:0]                  head_late;

  always_comb begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      head_on_time[c]   = on_time_q[popped_q[c]][c];
      head_late_open[c] = late_open_q[popped_q[c]][c];
      head_late[c]      = late_q[popped_q[c]][c];
    end
  end

  logic [VIEWS-1:0][MAX_CLASSES-1:0] on_time_d;
  logic [VIEWS-1:0][MAX_CLASSES-1:0] late_open_d;
  logic [VIEWS-1:0][MAX_CLASSES-1:0] late_d;

  always_comb begin
    for (int v = 0; v < VIEWS; v++) begin
      for (int c = 0; c < MAX_CLASSES; c++) begin
        logic known;
        logic reached;
        logic passed;

        known             = view_valid[v][c] & flags_ok & PRESENT[c];
        reached           = in_span(view[v][c].open_time, low_q, open_high_q, open_wrap_q);
        passed            = in_span(view[v][c].close_time, low_q, close_high_q, close_wrap_q);

        on_time_d[v][c]   = known & reached & ~passed;
        late_open_d[v][c] = known & reached & passed;
        late_d[v][c]      = known & passed;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_time_q   <= '0;
      late_open_q <= '0;
      late_q      <= '0;
    end else begin
      on_time_q   <= on_time_d;
      late_open_q <= late_open_d;
      late_q      <= late_d;
    end
  end

  // ===========================================================================
  // Close order
  // ===========================================================================

  // first[c][d]: the current head of c goes before that of d. Each pair keeps
  // the order of every head and next combination, selected by last cycle's pops.
  logic [PAIRS-1:0] pair_first;
  logic             first      [MAX_CLASSES][MAX_CLASSES];

  for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_row
    for (genvar d = c + 1; d < MAX_CLASSES; d++) begin : g_pair
      logic [VIEWS*VIEWS-1:0] order_d;
      logic [VIEWS*VIEWS-1:0] order_q;

      // Ties go to the lower class
      always_comb begin
        for (int vc = 0; vc < VIEWS; vc++) begin
          for (int vd = 0; vd < VIEWS; vd++) begin
            order_d[vc*VIEWS+vd] = ~earlier(view[vd][d].close_time, view[vc][c].close_time);
          end
        end
      end

      always_ff @(posedge clk) begin
        order_q <= order_d;
      end

      assign pair_first[pair_index(c, d)] = order_q[{popped_q[c], popped_q[d]}];
    end
  end

  always_comb begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      for (int d = 0; d < MAX_CLASSES; d++) begin
        if (c < d) begin
          first[c][d] = pair_first[pair_index(c, d)];
        end else if (c > d) begin
          first[c][d] = ~pair_first[pair_index(d, c)];
        end else begin
          first[c][d] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Arbiter
  // ===========================================================================

  logic                   go;
  logic                   send_ok;
  logic [MAX_CLASSES-1:0] drop;
  logic [MAX_CLASSES-1:0] eligible;
  logic [MAX_CLASSES-1:0] leader;
  logic [MAX_CLASSES-1:0] lowest;
  logic [MAX_CLASSES-1:0] grant;
  logic [MAX_CLASSES-1:0] release_pop;
  logic                   load;

  // Lock, flush, enable and TREADY are common to all classes, so they gate
  // the arbiter's result instead of its inputs and stay a short path to pop.
  assign go      = now_time.locked & ~flush;
  assign send_ok = go & ctrl.enable & (~m_axis_rel_tvalid | m_axis_rel_tready);

  always_comb begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      drop[c]     = go & head_late[c] & ~(ctrl.late_send[c] & ctrl.enable);
      eligible[c] = head_on_time[c] | (head_late_open[c] & ctrl.late_send[c]);
    end
  end

  // Close times more than P/2 apart can form a cycle with no leader, and then
  // the lowest eligible class goes, so that the stream never stalls.
  always_comb begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      leader[c] = eligible[c];
      for (int d = 0; d < MAX_CLASSES; d++) begin
        if (d != c) begin
          leader[c] &= ~eligible[d] | first[c][d];
        end
      end
    end
  end

  always_comb begin
    lowest = eligible & ~(eligible - 1'b1);
    grant  = (leader != '0) ? leader : lowest;
  end

  assign release_pop = grant & {MAX_CLASSES{send_ok}};
  assign load        = |release_pop;
  assign pop         = drop | release_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q <= '0;
    end else begin
      popped_q <= pop;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic                   valid_q;
  logic                   late_flag_q;
  logic [MAX_CLASSES-1:0] class_q;
  req_t                   data_q;
  req_t                   data_d;

  always_comb begin
    data_d = '0;
    for (int c = 0; c < MAX_CLASSES; c++) begin
      data_d |= grant[c] ? head[c].req : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= 1'b0;
      late_flag_q <= 1'b0;
      class_q     <= '0;
    end else if (load) begin
      valid_q     <= 1'b1;
      late_flag_q <= |(grant & head_late);
      class_q     <= grant;
    end else if (m_axis_rel_tready) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      data_q <= data_d;
    end
  end

  assign m_axis_rel_tvalid = valid_q;
  assign m_axis_rel_tdata  = REQ_DATA_W'(data_q);
  assign m_axis_rel_tuser  = late_flag_q;

  // ===========================================================================
  // Events
  // ===========================================================================

  logic taken;

  assign taken         = valid_q & m_axis_rel_tready;
  assign released      = class_q & {MAX_CLASSES{taken & ~late_flag_q}};
  assign released_late = class_q & {MAX_CLASSES{taken & late_flag_q}};
  assign dropped_late  = drop;

  // A popped request goes straight to the output register, which a flush
  // leaves to complete, so the release never holds a request to flush.
  assign flushed       = '0;
  assign busy          = valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions' disable on reset reads to the linter as a synchronous use
  // verilator lint_off SYNCASYNCNET
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  initial begin
    assert (PERIOD_CYCLES % 2 == 0 && HALF_CYCLES > 64'(AHEAD) + 2)
    else $fatal(1, "the SFN period must be even and above %0d cycles", 2 * AHEAD + 4);
  end

  function automatic logic reached_at(input logic [TIME_W-1:0] x, input logic [TIME_W-1:0] at);
    longint unsigned distance;
    distance = (at >= x) ? longint'(at) - longint'(x) : longint'(at) + PERIOD_CYCLES - longint'(x);
    return distance < HALF_CYCLES;
  endfunction

  // Times of the request on the stream, for the checks at its presentation
  logic [TIME_W-1:0] shown_open_q;
  logic [TIME_W-1:0] shown_close_q;
  logic              shown_new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_new_q <= 1'b0;
    end else begin
      shown_new_q <= load;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      if (release_pop[c]) begin
        shown_open_q  <= head[c].open_time;
        shown_close_q <= head[c].close_time;
      end
    end
  end

  a_pop_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (pop & ~head_valid) == '0)
  else $error("pop of an empty class queue");

  a_no_pop_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) flush |-> pop == '0)
  else $error("pop in a flush cycle");

  a_no_pop_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !now_time.locked |-> pop == '0)
  else $error("pop while unlocked");

  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(release_pop))
  else $error("more than one class released in a cycle");

  a_drop_or_release :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (drop & release_pop) == '0)
  else $error("one head both dropped and released");

  a_flags_need_head :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    ((head_on_time | head_late_open | head_late) & ~head_valid) == '0)
  else $error("window flags held for an empty class queue");

  a_no_absent_class :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    ((pop | released | released_late) & ~PRESENT) == '0)
  else $error("event of a class at or above num_classes");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_rel_tvalid && !m_axis_rel_tready |=> m_axis_rel_tvalid && $stable(
      m_axis_rel_tdata
  ) && $stable(
      m_axis_rel_tuser
  ) && $stable(
      class_q
  ))
  else $error("release beat changed while held");

  a_one_class_shown :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) m_axis_rel_tvalid |-> $onehot(
      class_q
  ))
  else $error("release beat without exactly one class");

  // A beat presented in the alignment cycle of a time jump was judged on the
  // old time line, so the time checks skip flush cycles.
  a_never_early :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    shown_new_q && !flush |-> reached_at(
      shown_open_q, now_time.now
  ))
  else $error("request presented before its window opened");

  a_late_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    shown_new_q && !flush |-> m_axis_rel_tuser[0] == (reached_at(
      shown_close_q, now_time.now
  ) && shown_close_q != now_time.now))
  else $error("late flag differs from the close time at presentation");
`endif

endmodule
