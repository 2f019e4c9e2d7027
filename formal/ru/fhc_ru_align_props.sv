// =============================================================================
// fhc_ru_align_props.sv : formal harness for the source ports and aligner
// =============================================================================

module fhc_ru_align_props
  import fhc_ru_pkg::*;
#(
    parameter int unsigned SOURCES    = 2,
    parameter int unsigned FIFO_DEPTH = 8,
    parameter int unsigned DESC_DEPTH = 2,
    parameter int unsigned PRB_LIMIT  = 2,
    parameter int unsigned WINDOW     = 4,
    parameter int unsigned BOUND      = 0
) (
    input logic clk,

    // Descriptors and control
    input logic                 s_axis_uldesc_tvalid,
    input logic [UL_DESC_W-1:0] s_axis_uldesc_tdata,
    input logic                 ul_enable,

    // Sources, without sample data
    input logic [SOURCES-1:0]                 s_axis_src_tvalid,
    input logic [SOURCES-1:0][SRC_USER_W-1:0] s_axis_src_tuser,
    input logic [SOURCES-1:0]                 s_axis_src_tlast,

    // Output credits
    input logic credit_return,

    // Choice of the watched descriptor
    input logic watch_pick
);

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // verilog_format: off
  localparam fhc_ru_cfg_t CFG = '{
      sources:         SOURCES,
      src_fifo_depth:  FIFO_DEPTH,
      desc_depth:      DESC_DEPTH,
      prb_limit:       PRB_LIMIT,
      counter_w:       FHC_RU_CFG_SMALL.counter_w,
      dl_enable_reset: FHC_RU_CFG_SMALL.dl_enable_reset,
      ul_enable_reset: FHC_RU_CFG_SMALL.ul_enable_reset,
      window_reset:    WINDOW
  };

  localparam int unsigned           PENDING_W   = 4;
  localparam int unsigned           OWED_W      = 4;
  localparam int unsigned           AGE_W       = 5;
  localparam int unsigned           BEATS_W     = PRB_W + 1;
  localparam int unsigned           WINDOW_USED = (WINDOW == 0) ? 1 : WINDOW;
  localparam int unsigned           SECOND      = WINDOW_USED + 4 * PRB_LIMIT + 2;
  localparam logic [MAX_SOURCES-1:0] SOURCE_MASK = MAX_SOURCES'((1 << SOURCES) - 1);

  localparam logic [2:0] ST_OUT    = 3'd0;
  localparam logic [2:0] ST_WAIT   = 3'd1;
  localparam logic [2:0] ST_IN     = 3'd2;
  localparam logic [2:0] ST_ABSENT = 3'd3;
  localparam logic [2:0] ST_ENDED  = 3'd4;
  // verilog_format: on

  // Sample data plays no part in pairing or issue, so the ports carry one
  // data bit and the sum is left out.
  typedef struct packed {
    logic                    data;
    logic                    mark;
    logic [SECTION_ID_W-1:0] section_id;
    logic                    last;
  } beat_t;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Source ports and aligner
  // ===========================================================================

  logic                         s_axis_uldesc_tready;
  logic         [  SOURCES-1:0] s_axis_src_tready;
  logic         [  SOURCES-1:0] head_valid;
  beat_t        [  SOURCES-1:0] head;
  logic         [  SOURCES-1:0] pop;
  logic         [  SOURCES-1:0] port_busy;
  logic         [  SOURCES-1:0] head_mark;
  logic         [  SOURCES-1:0][SECTION_ID_W-1:0] head_id;
  logic         [  SOURCES-1:0] head_last;

  logic                         issue_valid;
  ru_ul_issue_t                 issue;
  ru_ul_evt_t                   evt;
  logic                         align_busy;

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    fhc_ru_ul_port #(
        .DEPTH (FIFO_DEPTH),
        .beat_t(beat_t)
    ) u_port (
        .clk       (clk),
        .rst_n     (rst_n),
        .s_tvalid  (s_axis_src_tvalid[source]),
        .s_tready  (s_axis_src_tready[source]),
        .s_tdata   ('0),
        .s_tuser   (s_axis_src_tuser[source]),
        .s_tlast   (s_axis_src_tlast[source]),
        .head_valid(head_valid[source]),
        .head      (head[source]),
        .pop       (pop[source]),
        .busy      (port_busy[source])
    );

    assign head_mark[source] = head[source].mark;
    assign head_id[source]   = head[source].section_id;
    assign head_last[source] = head[source].last;
  end

  fhc_ru_ul_align #(
      .CFG    (CFG),
      .desc_t (ru_ul_desc_t),
      .issue_t(ru_ul_issue_t)
  ) u_align (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_uldesc_tvalid(s_axis_uldesc_tvalid),
      .s_axis_uldesc_tready(s_axis_uldesc_tready),
      .s_axis_uldesc_tdata (s_axis_uldesc_tdata),
      .ul_enable           (ul_enable),
      .window              (WINDOW_W'(WINDOW)),
      .head_valid          (head_valid),
      .head_mark           (head_mark),
      .head_id             (head_id),
      .head_last           (head_last),
      .pop                 (pop),
      .issue_valid         (issue_valid),
      .issue               (issue),
      .credit_return       (credit_return),
      .evt                 (evt),
      .busy                (align_busy)
  );

  // ===========================================================================
  // Output credits
  // ===========================================================================

  // The sum returns one credit for every issued beat, some cycles later
  logic [OWED_W-1:0] owed_q;
  logic              room;

  assign room = owed_q < OWED_W'(UL_OUT_SLOTS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(issue_valid) - OWED_W'(credit_return);
    end
  end

  always_comb begin
    assume (!credit_return || owed_q != '0);
  end

  // ===========================================================================
  // Active section and source standing
  // ===========================================================================

  // The harness reads which section is active, its mask and the standing of
  // each source from the aligner. The beats that each standing may take or
  // discard are the harness's own reading of the pairing rules.
  logic                                       section_on;
  logic [MAX_SOURCES-1:0]                     section_mask;
  logic [SECTION_ID_W-1:0]                    section_id;
  logic [SOURCES-1:0][2:0]                    state;
  logic [SOURCES-1:0]                         persist;
  logic [SOURCES-1:0]                         masked;
  logic [SOURCES-1:0][SECTION_ID_W-1:0]       distance;
  logic [SOURCES-1:0]                         marked;
  logic [SOURCES-1:0]                         paired;
  logic [SOURCES-1:0]                         stale;
  logic [SOURCES-1:0]                         unmarked;
  logic [SOURCES-1:0]                         contributing;
  logic [SOURCES-1:0]                         issue_pop;
  logic [SOURCES-1:0]                         discard;
  logic [SOURCES-1:0]                         discard_ok;
  logic [SOURCES-1:0]                         clear_to_issue;
  logic [SOURCES-1:0]                         acts;
  logic [SOURCES-1:0]                         run_q;

  assign section_on   = u_align.section_on;
  assign section_mask = u_align.cur_q.mask;
  assign section_id   = issue.user.section_id;

  for (genvar source = 0; source < SOURCES; source++) begin : g_standing
    assign state[source]   = u_align.state_q[source];
    assign persist[source] = u_align.persist_absent[source];
  end

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      masked[s]       = section_on && section_mask[s];
      distance[s]     = head_id[s] - section_id;
      marked[s]       = head_valid[s] && head_mark[s];
      unmarked[s]     = head_valid[s] && !head_mark[s];
      paired[s]       = marked[s] && distance[s] == '0;
      stale[s]        = marked[s] && distance[s][SECTION_ID_W-1];
      contributing[s] = masked[s] && ((state[s] == ST_WAIT && paired[s])
                                   || (state[s] == ST_IN && unmarked[s]));
      issue_pop[s]    = issue_valid && issue.add[s];
      discard[s]      = pop[s] && !issue_pop[s];

      // Unmarked while waiting for a mark, the start of a stale section, the
      // rest of a stale or long section, and the beats of an absent source
      discard_ok[s]   = (masked[s] && state[s] == ST_WAIT && (unmarked[s] || stale[s]))
                      || (run_q[s] && unmarked[s])
                      || (masked[s] && state[s] == ST_ABSENT && (unmarked[s] || paired[s]));

      // A mark at a paired source ends its section in the cycle it arrives
      clear_to_issue[s] = !masked[s] || state[s] == ST_ABSENT || state[s] == ST_ENDED
                        || contributing[s] || (state[s] == ST_IN && marked[s])
                        || (state[s] == ST_WAIT && persist[s]);

      // Head beats that the active section takes or discards. A lost mark, a
      // mark that ends a section and any mark at an absent source other than
      // the section's own wait for a later section.
      acts[s]         = (masked[s] && state[s] == ST_WAIT && (unmarked[s] || stale[s] || paired[s]))
                      || (masked[s] && state[s] == ST_IN && unmarked[s])
                      || (masked[s] && state[s] == ST_ABSENT && (unmarked[s] || paired[s]))
                      || (run_q[s] && unmarked[s]);
    end
  end

  // Stale and long discards go on through TLAST or up to the next mark
  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!rst_n) begin
        run_q[s] <= 1'b0;
      end else if ((discard[s] && masked[s] && state[s] == ST_WAIT && stale[s] && !head_last[s])
                   || (issue_pop[s] && issue.last && !head_last[s])) begin
        run_q[s] <= 1'b1;
      end else if (marked[s] || (pop[s] && head_last[s])) begin
        run_q[s] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Watched descriptor
  // ===========================================================================

  // The watched descriptor may be any valid one. Its distance counts the
  // valid sections still to complete ahead of it.
  ru_ul_desc_t                   desc_in;
  logic        [    PRB_W:0]     desc_end;
  logic                          desc_ok;
  logic                          desc_take;
  logic                          section_end;
  logic        [PENDING_W-1:0]   pending_q;
  logic                          open_q;

  assign desc_in     = ru_ul_desc_t'(s_axis_uldesc_tdata);
  assign desc_end    = (PRB_W + 1)'(desc_in.start_prb) + (PRB_W + 1)'(desc_in.prb_count);
  assign desc_ok     = desc_in.mask != '0 && (desc_in.mask & ~SOURCE_MASK) == '0
                       && desc_in.prb_count != '0 && 32'(desc_end) <= PRB_LIMIT
                       && desc_in.shift <= SHIFT_W'(2);
  assign desc_take   = s_axis_uldesc_tvalid && s_axis_uldesc_tready;
  assign section_end = issue_valid && issue.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      open_q    <= 1'b0;
    end else begin
      pending_q <= pending_q + PENDING_W'(desc_take && desc_ok) - PENDING_W'(section_end);
      if (issue_valid) begin
        open_q <= !issue.last;
      end
    end
  end

  logic                          watch_start;
  logic                          watch_armed_q;
  logic                          watch_done_q;
  logic [SECTION_ID_W-1:0]       watch_id_q;
  logic [       TAG_W-1:0]       watch_tag_q;
  logic [     SHIFT_W-1:0]       watch_shift_q;
  logic [     BEATS_W-1:0]       watch_beats_q;
  logic [     BEATS_W-1:0]       watch_pos_q;
  logic [   PENDING_W-1:0]       watch_ahead_q;
  logic                          watch_behind_q;
  logic                          watch_issue;

  assign watch_start = rst_n && desc_take && desc_ok && watch_pick && !watch_armed_q && !watch_done_q;
  assign watch_issue = watch_armed_q && watch_ahead_q == '0 && issue_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_armed_q <= 1'b0;
      watch_done_q  <= 1'b0;
    end else if (watch_start) begin
      watch_armed_q <= 1'b1;
    end else if (watch_issue && issue.last) begin
      watch_armed_q <= 1'b0;
      watch_done_q  <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_id_q    <= desc_in.section_id;
      watch_tag_q   <= desc_in.tag;
      watch_shift_q <= desc_in.shift;
      watch_beats_q <= {desc_in.prb_count, 1'b0};
      watch_pos_q   <= '0;
      watch_ahead_q  <= pending_q - PENDING_W'(section_end);
      watch_behind_q <= pending_q != PENDING_W'(section_end);
    end else if (watch_armed_q && issue_valid) begin
      if (watch_ahead_q != '0) begin
        watch_ahead_q <= watch_ahead_q - PENDING_W'(issue.last);
      end else begin
        watch_pos_q <= watch_pos_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Progress
  // ===========================================================================

  // A head beat that the active section takes or discards ages in every cycle
  // that it stays and the aligner holds an output credit, whatever the
  // sources send.
  logic [SOURCES-1:0][AGE_W-1:0] age_q;
  logic [SOURCES-1:0]            waits;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      waits[s] = acts[s] && !pop[s];
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!rst_n || !waits[s]) begin
        age_q[s] <= '0;
      end else if (room && !(&age_q[s])) begin
        age_q[s] <= age_q[s] + 1'b1;
      end
    end
  end

  // An active section's stall counts the cycles with a credit and a head
  // beat at some source in which no beat is issued
  logic [AGE_W-1:0] stall_q;
  logic             stalls;

  assign stalls = section_on && room && head_valid != '0 && !issue_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || issue_valid || !section_on) begin
      stall_q <= '0;
    end else if (stalls && !(&stall_q)) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  // ===========================================================================
  // Window
  // ===========================================================================

  // The window counts the cycles with a credit, a blocking source and some
  // head beat, from the last issue or the section's start. When it reaches
  // the window, every blocking source without a head beat is made absent,
  // and when it reaches the second threshold every blocking source.
  logic [AGE_W-1:0]   window_count_q;
  logic               window_counting;
  logic               window_expire;
  logic               window_second;
  logic [SOURCES-1:0] late_due_q;
  logic [SOURCES-1:0] late_missed;

  assign window_counting = section_on && room && !(&clear_to_issue) && head_valid != '0;
  assign window_expire   = window_counting && 32'(window_count_q) + 1 >= WINDOW_USED;
  assign window_second   = window_counting && 32'(window_count_q) + 1 >= SECOND;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_count_q <= '0;
      late_due_q     <= '0;
    end else begin
      if (issue_valid || !section_on) begin
        window_count_q <= '0;
      end else if (window_counting && !(&window_count_q)) begin
        window_count_q <= window_count_q + 1'b1;
      end
      late_due_q <= (window_expire ? ~clear_to_issue & ~head_valid : '0)
                    | (window_second ? ~clear_to_issue : '0);
    end
  end

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      late_missed[s] = late_due_q[s] && state[s] != ST_ABSENT;
    end
  end

  // ===========================================================================
  // Unmarked count
  // ===========================================================================

  // An absent source does not count the rest of a section it was paired in,
  // nor the beats behind a mark with the active ID, up to TLAST or a mark
  logic [SOURCES-1:0] own_q;
  logic [SOURCES-1:0] was_in_q;
  logic [SOURCES-1:0] own;
  logic [SOURCES-1:0] unmarked_due;
  logic [SOURCES-1:0] unmarked_due_q;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      own[s] = own_q[s] || (was_in_q[s] && state[s] == ST_ABSENT);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!rst_n) begin
        own_q[s]    <= 1'b0;
        was_in_q[s] <= 1'b0;
      end else begin
        own_q[s]    <= !section_end && masked[s] && state[s] == ST_ABSENT
                       && ((paired[s] && !head_last[s])
                           || (own[s] && !marked[s] && !(pop[s] && head_last[s])));
        was_in_q[s] <= !section_end && masked[s] && state[s] == ST_IN;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      unmarked_due[s] = discard[s] && unmarked[s] && masked[s] && !run_q[s]
                      && (state[s] == ST_WAIT || (state[s] == ST_ABSENT && !own[s]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unmarked_due_q <= '0;
    end else begin
      unmarked_due_q <= unmarked_due;
    end
  end

  // ===========================================================================
  // Assertions: pops
  // ===========================================================================

  logic pops_issue_ok;
  logic pops_discard_ok;
  logic pops_blocking_ok;
  logic pops_head_ok;
  logic add_ok;

  assign add_ok           = issue.add == MAX_SOURCES'(contributing);
  assign pops_issue_ok    = (MAX_SOURCES'(SOURCES'(issue.add) & ~pop) == '0)
                            && (issue.add & ~SOURCE_MASK) == '0;
  assign pops_discard_ok  = (discard & ~discard_ok) == '0;
  assign pops_blocking_ok = &clear_to_issue;
  assign pops_head_ok     = (pop & ~head_valid) == '0;

  a_issue_add :
  assert property (@(posedge clk) !rst_n || !issue_valid || add_ok);

  a_issue_pops :
  assert property (@(posedge clk) !rst_n || !issue_valid || pops_issue_ok);

  a_issue_unblocked :
  assert property (@(posedge clk) !rst_n || !issue_valid || pops_blocking_ok);

  a_issue_fill :
  assert property (@(posedge clk) !rst_n || !issue_valid || issue.user.fill == (issue.add == '0));

  a_discard_cause :
  assert property (@(posedge clk) !rst_n || pops_discard_ok);

  a_run_agrees :
  assert property (@(posedge clk) !rst_n || run_q == u_align.discard_q);

  a_unmarked_count :
  assert property (@(posedge clk) !rst_n || evt.unmarked[SOURCES-1:0] == unmarked_due_q);

  // ===========================================================================
  // Assertions: section order
  // ===========================================================================

  a_watch_fields :
  assert property (@(posedge clk)
    !rst_n || !watch_issue || (issue.user.section_id == watch_id_q && issue.user.tag == watch_tag_q
                               && issue.shift == watch_shift_q));

  a_watch_mark :
  assert property (@(posedge clk) !rst_n || !watch_issue || issue.user.mark == (watch_pos_q == '0));

  a_watch_last :
  assert property (@(posedge clk)
    !rst_n || !watch_issue || issue.last == (watch_pos_q + 1'b1 == watch_beats_q));

  a_watch_pending :
  assert property (@(posedge clk) !rst_n || !watch_armed_q || watch_ahead_q < pending_q);

  a_mark_opens :
  assert property (@(posedge clk) !rst_n || !issue_valid || issue.user.mark == !open_q);

  a_end_pending :
  assert property (@(posedge clk) !rst_n || !section_end || pending_q != '0);

  a_pending_range :
  assert property (@(posedge clk) !rst_n || 32'(pending_q) <= DESC_DEPTH);

  // ===========================================================================
  // Assertions: heads and credits
  // ===========================================================================

  a_pop_head :
  assert property (@(posedge clk) !rst_n || pops_head_ok);

  a_issue_credit :
  assert property (@(posedge clk) !rst_n || !issue_valid || room);

  a_credit_range :
  assert property (@(posedge clk) !rst_n || 32'(u_align.credits_q) <= UL_OUT_SLOTS);

  a_credit_count :
  assert property (@(posedge clk)
    !rst_n || 32'(u_align.credits_q) + 32'(owed_q) == UL_OUT_SLOTS);

  // ===========================================================================
  // Assertions: progress
  // ===========================================================================

  logic age_ok;

  always_comb begin
    age_ok = 1'b1;
    for (int s = 0; s < SOURCES; s++) begin
      if (32'(age_q[s]) > SECOND + BOUND) begin
        age_ok = 1'b0;
      end
    end
  end

  a_progress :
  assert property (@(posedge clk) !rst_n || age_ok);

  a_section_progress :
  assert property (@(posedge clk) !rst_n || 32'(stall_q) <= SECOND + BOUND);

  a_issue_after_second :
  assert property (@(posedge clk)
    !rst_n || !section_on || !room || 32'(stall_q) < SECOND || issue_valid);

  a_window_expiry :
  assert property (@(posedge clk) !rst_n || late_missed == '0);

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic age_top;

  always_comb begin
    age_top = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      if (32'(age_q[s]) == SECOND + BOUND) begin
        age_top = 1'b1;
      end
    end
  end

  c_issue_two :
  cover property (@(posedge clk) rst_n && issue_valid && issue.add[1:0] == 2'b11);

  c_issue_fill :
  cover property (@(posedge clk) rst_n && issue_valid && issue.user.fill && !issue.user.mark);

  c_discard_unmarked :
  cover property (@(posedge clk) rst_n && discard[0] && masked[0] && state[0] == ST_WAIT && unmarked[0]);

  c_discard_stale :
  cover property (@(posedge clk) rst_n && discard[0] && stale[0]);

  c_discard_long :
  cover property (@(posedge clk) rst_n && discard[0] && run_q[0] && !masked[0]);

  c_discard_absent :
  cover property (@(posedge clk) rst_n && discard[1] && state[1] == ST_ABSENT && paired[1]);

  c_watch_behind :
  cover property (@(posedge clk) rst_n && watch_issue && issue.last && watch_behind_q
                  && 32'(watch_beats_q) == 4);

  c_fifo_full :
  cover property (@(posedge clk) rst_n && 32'(g_source[0].u_port.held_q) == FIFO_DEPTH
                  && !s_axis_src_tready[0]);

  c_credits_out :
  cover property (@(posedge clk) rst_n && !room && credit_return);

  c_window_expiry :
  cover property (@(posedge clk) rst_n && late_due_q != '0 && head_valid != '0);

  c_progress_top :
  cover property (@(posedge clk) rst_n && age_top);

  c_second_expiry :
  cover property (@(posedge clk) rst_n && window_second && (~clear_to_issue & head_valid) != '0);

  c_absent_unmarked :
  cover property (@(posedge clk) rst_n && unmarked_due[1] && state[1] == ST_ABSENT);

endmodule
