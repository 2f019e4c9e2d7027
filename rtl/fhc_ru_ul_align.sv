// =============================================================================
// fhc_ru_ul_align.sv : uplink descriptor queue, pairing, window and issue
// =============================================================================

module fhc_ru_ul_align
  import fhc_ru_pkg::*;
#(
    parameter fhc_ru_cfg_t CFG     = FHC_RU_CFG_DEFAULT,
    parameter type         desc_t  = ru_ul_desc_t,
    parameter type         issue_t = ru_ul_issue_t
) (
    input logic clk,
    input logic rst_n,

    // Uplink descriptors
    input  logic                 s_axis_uldesc_tvalid,
    output logic                 s_axis_uldesc_tready,
    input  logic [UL_DESC_W-1:0] s_axis_uldesc_tdata,

    // Control
    input logic                ul_enable,
    input logic [WINDOW_W-1:0] window,

    // Source FIFO heads
    input  logic [CFG.sources-1:0]                   head_valid,
    input  logic [CFG.sources-1:0]                   head_mark,
    input  logic [CFG.sources-1:0][SECTION_ID_W-1:0] head_id,
    input  logic [CFG.sources-1:0]                   head_last,
    output logic [CFG.sources-1:0]                   pop,

    // Issued beats
    output logic   issue_valid,
    output issue_t issue,
    input  logic   credit_return,

    output ru_ul_evt_t evt,
    output logic       busy
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned SOURCES       = CFG.sources;
  localparam int unsigned LIMIT_W       = PRB_W + 1;
  localparam int unsigned BEAT_INDEX_W  = PRB_W + 1;
  localparam int unsigned QUEUE_COUNT_W = $clog2(CFG.desc_depth + 1);
  localparam int unsigned HELD_W        = QUEUE_COUNT_W + 1;
  localparam int unsigned CREDIT_W      = $clog2(UL_OUT_SLOTS + 1);
  localparam int unsigned COUNT_W       = WINDOW_W + 1;
  localparam int unsigned SECOND_GAP    = 4 * CFG.prb_limit + 2;

  localparam logic [LIMIT_W-1:0]     PRB_LIMIT    = LIMIT_W'(CFG.prb_limit);
  localparam logic [HELD_W-1:0]      QUEUE_DEPTH  = HELD_W'(CFG.desc_depth);
  localparam logic [CREDIT_W-1:0]    ALL_CREDITS  = CREDIT_W'(UL_OUT_SLOTS);
  localparam logic [SHIFT_W-1:0]     MAX_SHIFT    = SHIFT_W'(2);
  localparam logic [MAX_SOURCES-1:0] SOURCE_MASK  = MAX_SOURCES'((1 << SOURCES) - 1);
  localparam logic [COUNT_W-1:0]     COUNT_LIMIT  = '1;
  localparam logic [COUNT_W-1:0]     EXCESS_FROM  = COUNT_W'(SECOND_GAP - 1);
  // verilog_format: on

  // Checks are made on the way into the queue
  typedef struct packed {
    logic                    invalid;
    logic [SECTION_ID_W-1:0] section_id;
    logic [TAG_W-1:0]        tag;
    logic [SHIFT_W-1:0]      shift;
    logic [MAX_SOURCES-1:0]  mask;
    logic [BEAT_INDEX_W-1:0] last_beat;
  } queued_t;

  // Standing of one source towards the active section
  typedef enum logic [2:0] {
    SRC_OUT,
    SRC_WAIT,
    SRC_IN,
    SRC_ABSENT,
    SRC_ENDED
  } src_state_e;

  // ===========================================================================
  // Descriptor checks
  // ===========================================================================

  desc_t                 desc_in;
  queued_t               desc_checked;
  logic    [LIMIT_W-1:0] range_end;

  assign desc_in   = desc_t'(s_axis_uldesc_tdata);
  assign range_end = LIMIT_W'(desc_in.start_prb) + LIMIT_W'(desc_in.prb_count);

  always_comb begin
    desc_checked = '0;
    desc_checked.invalid    = (desc_in.mask == '0) || ((desc_in.mask & ~SOURCE_MASK) != '0)
                            || (desc_in.prb_count == '0) || (range_end > PRB_LIMIT)
                            || (desc_in.shift > MAX_SHIFT);
    desc_checked.section_id = desc_in.section_id;
    desc_checked.tag = desc_in.tag;
    desc_checked.shift = desc_in.shift;
    desc_checked.mask = desc_in.mask;
    desc_checked.last_beat = {desc_in.prb_count, 1'b0} - 1'b1;
  end

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================

  // The active descriptor leaves the FIFO for the section registers but keeps
  // its place in the queue, so the queue holds desc_depth in all.
  queued_t                     queue_head;
  logic                        queue_full;
  logic                        queue_empty;
  logic    [QUEUE_COUNT_W-1:0] queue_count;
  logic                        desc_push;
  logic                        load;
  logic                        running_q;
  logic                        cur_valid_q;
  logic    [       HELD_W-1:0] held;

  // TREADY stays low through reset although the enable resets high
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign held                 = HELD_W'(queue_count) + HELD_W'(cur_valid_q);
  assign s_axis_uldesc_tready = running_q & ul_enable & (held < QUEUE_DEPTH);
  assign desc_push            = s_axis_uldesc_tvalid & s_axis_uldesc_tready;

  fhc_fifo #(
      .data_t(queued_t),
      .DEPTH (CFG.desc_depth)
  ) u_desc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (desc_push),
      .push_data(desc_checked),
      .pop      (load),
      .head     (queue_head),
      .full     (queue_full),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  // ===========================================================================
  // Active section
  // ===========================================================================

  queued_t                    cur_q;
  logic                       fresh_q;
  logic                       first_q;
  logic                       final_q;
  logic    [BEAT_INDEX_W-1:0] beat_q;
  logic                       section_on;
  logic                       drop;
  logic                       issue_go;
  logic                       done;

  assign section_on = cur_valid_q & ~cur_q.invalid;
  assign drop       = cur_valid_q & cur_q.invalid;
  assign done       = drop | (issue_go & final_q);
  assign load       = (done | ~cur_valid_q) & ~queue_empty;

  // The next descriptor is taken in the cycle the last beat issues, so the
  // new section pairs in the following cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      fresh_q     <= 1'b0;
      first_q     <= 1'b0;
      final_q     <= 1'b0;
      beat_q      <= '0;
    end else begin
      fresh_q <= load;
      if (load) begin
        cur_valid_q <= 1'b1;
        first_q     <= 1'b1;
        final_q     <= 1'b0;
        beat_q      <= '0;
      end else if (done) begin
        cur_valid_q <= 1'b0;
      end else if (issue_go) begin
        first_q <= 1'b0;
        final_q <= (beat_q + 1'b1 == cur_q.last_beat);
        beat_q  <= beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cur_q <= queue_head;
    end
  end

  // ===========================================================================
  // Credits
  // ===========================================================================

  logic [CREDIT_W-1:0] credits_q;
  logic                credit_ok;

  assign credit_ok = (credits_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= ALL_CREDITS;
    end else begin
      case ({
        issue_go, credit_return
      })
        2'b10:   credits_q <= credits_q - 1'b1;
        2'b01:   credits_q <= credits_q + 1'b1;
        default: credits_q <= credits_q;
      endcase
    end
  end

  // ===========================================================================
  // Source heads
  // ===========================================================================

  src_state_e [SOURCES-1:0] state_q;
  logic       [SOURCES-1:0] discard_q;
  logic       [SOURCES-1:0] own_q;
  logic       [SOURCES-1:0] persist_q;

  logic       [SOURCES-1:0] paired;
  logic       [SOURCES-1:0] lost_head;
  logic       [SOURCES-1:0] stale_head;
  logic       [SOURCES-1:0] persist_absent;
  logic       [SOURCES-1:0] block;
  logic       [SOURCES-1:0] contrib;
  logic       [SOURCES-1:0] discard_pop;
  logic       [SOURCES-1:0] early_end;

  // Every decision that gates the issue comes from the head registers and an
  // equality compare. The distance only sorts beats that block anyway.
  for (genvar s = 0; s < SOURCES; s++) begin : g_head
    logic [SECTION_ID_W-1:0] distance;
    logic                    marked;

    assign marked            = head_valid[s] & head_mark[s];
    assign distance          = head_id[s] - cur_q.section_id;
    assign paired[s]         = marked && head_id[s] == cur_q.section_id;
    assign lost_head[s]      = marked && distance != '0 && !distance[SECTION_ID_W-1];
    assign stale_head[s]     = marked && distance[SECTION_ID_W-1];
    assign persist_absent[s] = fresh_q && state_q[s] == SRC_WAIT && persist_q[s] && !head_valid[s];

    always_comb begin
      block[s]       = 1'b0;
      contrib[s]     = 1'b0;
      discard_pop[s] = 1'b0;
      early_end[s]   = 1'b0;
      unique case (state_q[s])
        SRC_WAIT: begin
          block[s]       = !paired[s] && !persist_absent[s];
          contrib[s]     = paired[s];
          discard_pop[s] = head_valid[s] && (!head_mark[s] || stale_head[s]);
        end
        SRC_IN: begin
          block[s]     = !head_valid[s];
          contrib[s]   = head_valid[s] && !head_mark[s];
          early_end[s] = marked;
        end
        SRC_ABSENT: discard_pop[s] = head_valid[s] && (!head_mark[s] || paired[s]);
        SRC_OUT:    discard_pop[s] = discard_q[s] && head_valid[s] && !head_mark[s];
        default:    ;
      endcase
    end
  end

  // ===========================================================================
  // Window
  // ===========================================================================

  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] excess_q;
  logic               counting;
  logic               expire;
  logic               second_expiry;

  // Both expiries compare the count after its increment, so a window of 0
  // acts as 1. The window register is read as it stands, so a write applies
  // from the next cycle. excess_q runs SECOND_GAP behind the incremented
  // count, which keeps the window out of an adder on the second threshold.
  assign counting      = section_on && credit_ok && (block != '0) && (head_valid != '0);
  assign expire        = counting && ({1'b0, count_q} + 1'b1 >= (COUNT_W + 1)'(window));
  assign second_expiry = counting && (excess_q != '0) && (excess_q >= COUNT_W'(window));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      excess_q <= '0;
    end else if (load || issue_go) begin
      count_q  <= '0;
      excess_q <= '0;
    end else if (counting && count_q != COUNT_LIMIT) begin
      count_q <= count_q + 1'b1;
      if (count_q >= EXCESS_FROM) begin
        excess_q <= excess_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic [SOURCES-1:0] made_late;
  logic [SOURCES-1:0] issue_pop;

  assign issue_go  = section_on && credit_ok && (block == '0);
  assign made_late = (expire ? (block & ~head_valid) : '0) | (second_expiry ? block : '0);
  assign issue_pop = issue_go ? contrib : '0;
  assign pop       = issue_pop | discard_pop;

  always_comb begin
    issue                 = '0;
    issue.add             = MAX_SOURCES'(contrib);
    issue.shift           = cur_q.shift;
    issue.user.mark       = first_q;
    issue.user.tag        = cur_q.tag;
    issue.user.section_id = cur_q.section_id;
    issue.user.fill       = (contrib == '0);
    issue.last            = final_q;
  end

  assign issue_valid = issue_go;

  // ===========================================================================
  // Source state
  // ===========================================================================

  logic [SOURCES-1:0] short_end;
  logic [SOURCES-1:0] long_run;

  for (genvar s = 0; s < SOURCES; s++) begin : g_state
    src_state_e state_next;
    logic       discard_next;
    logic       own_next;

    assign short_end[s] = early_end[s] || (issue_pop[s] && head_last[s] && !final_q);
    assign long_run[s]  = issue_pop[s] && !head_last[s] && final_q;

    always_comb begin
      state_next = state_q[s];
      if (persist_absent[s] || made_late[s] || (state_q[s] == SRC_WAIT && lost_head[s])) begin
        state_next = SRC_ABSENT;
      end else if (short_end[s]) begin
        state_next = SRC_ENDED;
      end else if (issue_pop[s] && state_q[s] == SRC_WAIT) begin
        state_next = SRC_IN;
      end

      if (done || !cur_valid_q) begin
        state_next = (load && queue_head.mask[s] && !queue_head.invalid) ? SRC_WAIT : SRC_OUT;
      end
    end

    // A stale or long discard stops at the next marked beat and goes on
    // across sections until then or until TLAST.
    always_comb begin
      discard_next = discard_q[s];
      if ((state_q[s] == SRC_WAIT && stale_head[s] && !head_last[s]) || long_run[s]) begin
        discard_next = 1'b1;
      end else if (head_valid[s] && (head_mark[s] || (pop[s] && head_last[s]))) begin
        discard_next = 1'b0;
      end
    end

    // An absent source discards the rest of its own section without a count.
    // That is a section it was paired in, or one whose mark carries the
    // active ID, up to its TLAST or the next marked beat.
    always_comb begin
      own_next = own_q[s];
      if ((state_q[s] == SRC_IN && made_late[s])
          || (state_q[s] == SRC_ABSENT && paired[s] && !head_last[s])) begin
        own_next = 1'b1;
      end else if (head_valid[s] && (head_mark[s] || (pop[s] && head_last[s]))) begin
        own_next = 1'b0;
      end

      if (state_next != SRC_ABSENT) begin
        own_next = 1'b0;
      end
    end

    // The second expiry can make a source absent with a beat at its head, and
    // that beat ends the persistence at once.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[s]   <= SRC_OUT;
        discard_q[s] <= 1'b0;
        own_q[s]     <= 1'b0;
        persist_q[s] <= 1'b0;
      end else begin
        state_q[s]   <= state_next;
        discard_q[s] <= discard_next;
        own_q[s]     <= own_next;
        if (head_valid[s]) begin
          persist_q[s] <= 1'b0;
        end else if (made_late[s]) begin
          persist_q[s] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Events and busy
  // ===========================================================================

  ru_ul_evt_t evt_next;
  ru_ul_evt_t evt_q;

  always_comb begin
    evt_next              = '0;
    evt_next.invalid      = drop;
    evt_next.zero_section = issue_go && first_q && (contrib == '0);
    for (int s = 0; s < SOURCES; s++) begin
      evt_next.lost[s] = state_q[s] == SRC_WAIT && lost_head[s];
      evt_next.stale[s] = state_q[s] == SRC_WAIT && stale_head[s];
      evt_next.unmarked[s]      = (state_q[s] == SRC_WAIT || (state_q[s] == SRC_ABSENT && !own_q[s]))
                                && head_valid[s] && !head_mark[s] && !discard_q[s];
      evt_next.late[s] = persist_absent[s] || made_late[s];
      evt_next.short_section[s] = short_end[s];
      evt_next.long_section[s] = long_run[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_next;
    end
  end

  assign evt  = evt_q;
  assign busy = cur_valid_q | ~queue_empty | (discard_q != '0);

  logic unused_inputs;
  assign unused_inputs = ^{desc_in.reserved, queue_full};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  a_pop_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (pop & ~head_valid) == '0)
  else $error("pop of a source without a head beat");

  a_pop_one_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (issue_pop & discard_pop) == '0)
  else $error("source popped for an issue and a discard at once");

  a_issue_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) issue_valid |-> credits_q != '0)
  else $error("beat issued without a credit");

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) credits_q <= ALL_CREDITS)
  else $error("more credits than output slots");

  a_credit_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    credit_return && !issue_go |-> credits_q < ALL_CREDITS)
  else $error("credit returned with every credit held");

  a_issue_in_section :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) issue_valid |-> section_on)
  else $error("beat issued without a valid active section");

  a_add_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    issue_valid |-> (issue.add & ~cur_q.mask) == '0)
  else $error("beat adds a source outside the mask");

  a_beat_in_section :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    section_on |-> beat_q <= cur_q.last_beat && final_q == (beat_q == cur_q.last_beat))
  else $error("beat position beyond the section");

  a_mark_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    section_on |-> first_q == (beat_q == '0))
  else $error("first-beat flag disagrees with the position");

  a_masked_states :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    section_on |-> (cur_q.mask & ~SOURCE_MASK) == '0)
  else $error("active section masks a source that is not built");

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) held <= QUEUE_DEPTH)
  else $error("more descriptors held than the queue depth");

  a_desc_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    desc_push |-> ul_enable && held < QUEUE_DEPTH)
  else $error("descriptor accepted without room or while disabled");

  a_late_has_no_head :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !second_expiry |-> (made_late & head_valid) == '0)
  else $error("source with a head beat made absent before the second expiry");

  a_issue_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !(issue_go && (expire || second_expiry)))
  else $error("window expired in an issue cycle");

  a_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) second_expiry |-> expire)
  else $error("second expiry before the first");

  a_second_clears_block :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    second_expiry |-> (block & ~made_late) == '0)
  else $error("source still blocks after the second expiry");

  a_issue_after_second :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) second_expiry |=> issue_go)
  else $error("no issue in the cycle after the second expiry");

  a_excess_tracks_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    excess_q == ((count_q >= EXCESS_FROM) ? count_q - EXCESS_FROM : '0))
  else $error("second threshold count out of step with the window count");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !$isunknown(
      {pop, issue_valid, s_axis_uldesc_tready, evt, busy}
  ))
  else $error("aligner control output unknown");

  for (genvar s = 0; s < SOURCES; s++) begin : g_check
    a_state_matches_mask :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      section_on |-> (state_q[s] != SRC_OUT) == cur_q.mask[s])
    else $error("source %0d state disagrees with the mask", s);

    a_out_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      !section_on |-> state_q[s] == SRC_OUT)
    else $error("source %0d in a section with none active", s);

    a_no_discard_in_section :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      (state_q[s] == SRC_IN || state_q[s] == SRC_ENDED) |-> !discard_q[s])
    else $error("source %0d discards inside its own section", s);

    a_own_only_absent :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      own_q[s] |-> state_q[s] == SRC_ABSENT && !discard_q[s])
    else $error("source %0d discards its own section while not absent", s);

    a_absent_unmarked_counted :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      state_q[s] == SRC_ABSENT && head_valid[s] && !head_mark[s] |-> pop[s]
        && (evt_next.unmarked[s] != (own_q[s] || discard_q[s])))
    else $error("source %0d absent discard of an unmarked beat miscounted", s);
  end

`ifdef FHC_ASSUME_AXI_INPUTS
  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    s_axis_uldesc_tvalid && !s_axis_uldesc_tready |=> s_axis_uldesc_tvalid
      && $stable(
      s_axis_uldesc_tdata
  ))
  else $error("descriptor master changed a held descriptor");
`endif
`endif

endmodule
