// =============================================================================
// fhc_credit_props.sv : formal harness for the egress credit loop
// =============================================================================

module fhc_credit_props
  import fhc_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH   = 8,
    parameter int unsigned PRB_LIMIT    = FHC_CFG_DEFAULT.prb_limit,
    parameter int unsigned DESC_DEPTH   = FHC_CFG_DEFAULT.desc_fifo_depth,
    parameter int unsigned CREDIT_BOUND = 6
) (
    input logic clk,

    // Sample and descriptor ingress
    input logic                   s_axis_iq_tvalid,
    input logic [  IQ_USER_W-1:0] s_axis_iq_tuser,
    input logic                   s_axis_iq_tlast,
    input logic                   s_axis_desc_tvalid,
    input logic [DESC_DATA_W-1:0] s_axis_desc_tdata,
    input logic                   global_enable,
    input logic [NUM_STREAMS-1:0] stream_enable,

    // Pipeline delay and record size
    input logic                     release_pick,
    input logic [       MASK_W-1:0] mask,
    input logic [NUM_COMP_CAND-1:0] pass,
    input logic [        QAM_W-1:0] qam_bits,

    // Packer and egress
    input logic [TIMEOUT_W-1:0] flush_timeout,
    input logic                 m_axis_egress_tready,

    // Choice of the watched PRB
    input logic watch_pick
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned PIPE_PTR_W = ($clog2(FIFO_DEPTH) < 4) ? $clog2(FIFO_DEPTH) : 4;
  localparam int unsigned PIPE_DEPTH = 1 << PIPE_PTR_W;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1) + 1;
  localparam int unsigned AGE_W = 5;
  localparam int unsigned SUM_W = RESERVED_W + 1;

  localparam fhc_cfg_t CFG = '{
      prb_limit: PRB_LIMIT,
      desc_fifo_depth: DESC_DEPTH,
      egress_fifo_depth: FIFO_DEPTH,
      flush_timeout_reset: FHC_CFG_DEFAULT.flush_timeout_reset,
      budget_reset: FHC_CFG_DEFAULT.budget_reset,
      global_enable_reset: FHC_CFG_DEFAULT.global_enable_reset,
      stream_enable_reset: FHC_CFG_DEFAULT.stream_enable_reset
  };

  // Beats a PRB must reserve, by its place in the section, from the
  // flow-control rule rather than from the package helper
  function automatic logic [RESERVE_W-1:0] expected_reserve(input logic first, input logic last);
    if (first && !last) begin
      return RESERVE_W'(1);
    end
    if (last && !first) begin
      return RESERVE_W'(3);
    end
    return RESERVE_W'(2);
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Ingress
  // ===========================================================================

  fhc_ctrl_t                       ctrl;
  logic                            iq_tready;
  logic                            desc_tready;
  logic         [FIFO_LEVEL_W-1:0] fifo_level;
  logic         [   RESERVE_W-1:0] credit_return;
  logic         [  RESERVED_W-1:0] reserved_beats;
  logic                            beat_valid;
  fhc_beat_t                       beat;
  fhc_err_evt_t                    err_evt;
  logic                            ingress_busy;

  assign ctrl = '{
          global_enable: global_enable,
          stream_enable: stream_enable,
          stream_budget: '0,
          flush_timeout: flush_timeout
      };

  fhc_ingress #(
      .CFG   (CFG),
      .desc_t(fhc_desc_t),
      .beat_t(fhc_beat_t)
  ) u_ingress (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_iq_tvalid  (s_axis_iq_tvalid),
      .s_axis_iq_tready  (iq_tready),
      .s_axis_iq_tdata   ('0),
      .s_axis_iq_tuser   (s_axis_iq_tuser),
      .s_axis_iq_tlast   (s_axis_iq_tlast),
      .s_axis_desc_tvalid(s_axis_desc_tvalid),
      .s_axis_desc_tready(desc_tready),
      .s_axis_desc_tdata (s_axis_desc_tdata),
      .ctrl              (ctrl),
      .fifo_level        (fifo_level),
      .credit_return     (credit_return),
      .reserved_beats    (reserved_beats),
      .beat_valid        (beat_valid),
      .beat              (beat),
      .err_evt           (err_evt),
      .busy              (ingress_busy)
  );

  // ===========================================================================
  // Abstract pipeline
  // ===========================================================================

  // The ingress, selector, packer core and egress FIFO are the real RTL.
  // The PRB exponent, encoders and inline check between them are replaced by
  // an in-order queue that keeps only each PRB's place in its section, which
  // is all that the credit loop reads. A PRB leaves the queue after any
  // delay, at most one every two cycles, so other pipeline latencies are
  // covered and not only the present 17 cycles. A release is forced only when
  // the queue is one short of full, which the reservations never allow at a
  // FIFO depth of 8 or less, and which no fixed latency up to 26 cycles
  // reaches at the shipped depth. The record length comes from the real
  // selector through free mask, pass and QAM inputs, so every record format
  // is covered. Sample data is tied to zero because no credit decision reads
  // a payload bit.
  typedef struct packed {
    logic first;
    logic last;
  } token_t;

  token_t                  pipe_q       [PIPE_DEPTH];
  logic   [PIPE_PTR_W-1:0] pipe_wr_q;
  logic   [PIPE_PTR_W-1:0] pipe_rd_q;
  logic   [   COUNT_W-1:0] pipe_count_q;
  logic                    released_q;
  logic                    pushed_q;
  logic                    pipe_push;
  logic                    pipe_release;
  token_t                  pipe_head;

  assign pipe_push = rst_n && beat_valid && beat.beat_b;
  assign pipe_release = rst_n && pipe_count_q != '0 && !released_q
                        && (release_pick || 32'(pipe_count_q) >= PIPE_DEPTH - 1);
  assign pipe_head = pipe_q[pipe_rd_q];

  always_ff @(posedge clk) begin
    if (pipe_push) begin
      pipe_q[pipe_wr_q] <= '{first: beat.sec_first, last: beat.sec_last};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_wr_q    <= '0;
      pipe_rd_q    <= '0;
      pipe_count_q <= '0;
      released_q   <= 1'b0;
      pushed_q     <= 1'b0;
    end else begin
      pipe_wr_q    <= pipe_wr_q + PIPE_PTR_W'(pipe_push);
      pipe_rd_q    <= pipe_rd_q + PIPE_PTR_W'(pipe_release);
      pipe_count_q <= pipe_count_q + COUNT_W'(pipe_push) - COUNT_W'(pipe_release);
      released_q   <= pipe_release;
      pushed_q     <= pipe_push;
    end
  end

  fhc_check_res_t res;

  always_comb begin
    res                       = '0;
    res.ctx.beat.sec_first    = pipe_head.first;
    res.ctx.beat.sec_last     = pipe_head.last;
    res.ctx.beat.sec.mask     = mask;
    res.ctx.beat.sec.qam_bits = qam_bits;
    res.pass                  = pass;
  end

  // ===========================================================================
  // Selector, packer and egress FIFO
  // ===========================================================================

  fhc_stat_evt_t                     stat_evt;
  logic                              m_axis_egress_tvalid;
  logic          [EGRESS_DATA_W-1:0] m_axis_egress_tdata;
  logic          [ EGRESS_BYTES-1:0] m_axis_egress_tkeep;
  logic                              m_axis_egress_tlast;
  logic                              pack_busy;

  fhc_select_pack #(
      .CFG    (CFG),
      .bfp_t  (fhc_bfp_beat_t),
      .mulaw_t(fhc_mulaw_beat_t),
      .mod_t  (fhc_mod_beat_t),
      .res_t  (fhc_check_res_t)
  ) u_select_pack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enc_valid           (1'b0),
      .bfp_beat            ('0),
      .mulaw_beat          ('0),
      .mod_beat            ('0),
      .res_valid           (pipe_release),
      .res                 (res),
      .flush_timeout       (flush_timeout),
      .reserved_beats      (reserved_beats),
      .fifo_level          (fifo_level),
      .credit_return       (credit_return),
      .stat_evt            (stat_evt),
      .m_axis_egress_tvalid(m_axis_egress_tvalid),
      .m_axis_egress_tready(m_axis_egress_tready),
      .m_axis_egress_tdata (m_axis_egress_tdata),
      .m_axis_egress_tkeep (m_axis_egress_tkeep),
      .m_axis_egress_tlast (m_axis_egress_tlast),
      .busy                (pack_busy)
  );

  // Egress FIFO write and the record handed to the packer
  logic                 fifo_write;
  logic                 flush_write;
  logic                 rec_valid;
  logic [RESERVE_W-1:0] rec_credit;
  logic [          1:0] rec_beats;

  assign fifo_write  = u_select_pack.beat_valid;
  assign flush_write = u_select_pack.beat_valid && u_select_pack.beat_flush;
  assign rec_valid   = u_select_pack.rec_valid;
  assign rec_credit  = u_select_pack.rec_credit;
  assign rec_beats   = 2'(u_select_pack.u_packer_core.made_count);

  // ===========================================================================
  // Packer state read by the lemmas
  // ===========================================================================

  localparam int unsigned CQ_DEPTH = 4;
  localparam int unsigned CQ_W = 2;
  localparam int unsigned TALLY_W = 5;

  logic [        1:0] state;
  logic [        4:0] res_count;
  logic [        1:0] occ;
  logic [TALLY_W-1:0] made_tally;
  logic [TALLY_W-1:0] sent_tally;
  logic [   CQ_W-1:0] cq_rd;
  logic [   CQ_W-1:0] cq_wr;
  logic [     CQ_W:0] cq_count;
  logic               cq_push;
  logic               cq_pop;
  logic               flush_head;
  logic               flush_second;
  logic               flush_third;

  assign state        = 2'(u_ingress.state_q);
  assign res_count    = 5'(u_select_pack.u_packer_core.res_count_q);
  assign occ          = 2'(u_select_pack.u_packer_core.occ_q);
  assign made_tally   = u_select_pack.u_packer_core.made_tally_q;
  assign sent_tally   = u_select_pack.u_packer_core.sent_tally_q;
  assign cq_rd        = u_select_pack.u_packer_core.cq_rd_q;
  assign cq_wr        = u_select_pack.u_packer_core.cq_wr_q;
  assign cq_count     = u_select_pack.u_packer_core.cq_count_q;
  assign cq_push      = u_select_pack.u_packer_core.cq_push;
  assign cq_pop       = u_select_pack.u_packer_core.cq_pop;
  assign flush_head   = occ != '0 && u_select_pack.u_packer_core.buffer_q[0].flush;
  assign flush_second = occ >= 2'd2 && u_select_pack.u_packer_core.buffer_q[1].flush;
  assign flush_third  = occ == 2'd3 && u_select_pack.u_packer_core.buffer_q[2].flush;

  // Descriptor queue entries keep the count flags made at the push
  logic desc_flags_ok;

  always_comb begin
    desc_flags_ok = 1'b1;
    for (int k = 0; k < DESC_DEPTH; k++) begin
      int unsigned slot;
      slot = (32'(u_ingress.u_desc_queue.read_ptr_q) + k) % DESC_DEPTH;
      if (k < 32'(u_ingress.u_desc_queue.count_q)) begin
        desc_flags_ok = desc_flags_ok
                        && u_ingress.u_desc_queue.slots_q[slot].count_zero
                           == (u_ingress.u_desc_queue.slots_q[slot].desc.prb_count == '0)
                        && u_ingress.u_desc_queue.slots_q[slot].count_one
                           == (u_ingress.u_desc_queue.slots_q[slot].desc.prb_count == PRB_W'(1));
      end
    end
  end

  logic [RESERVE_W-1:0] cq_credit[CQ_DEPTH];
  logic [  TALLY_W-1:0] cq_target[CQ_DEPTH];

  always_comb begin
    for (int i = 0; i < CQ_DEPTH; i++) begin
      cq_credit[i] = u_select_pack.u_packer_core.cq_q[i].credit;
      cq_target[i] = u_select_pack.u_packer_core.cq_q[i].target;
    end
  end

  // ===========================================================================
  // Credit accounting
  // ===========================================================================

  // A PRB counts as admitted when its beat A leaves the ingress, one cycle
  // after the reservation was added to reserved_beats.
  logic                 beat_a;
  logic                 beat_b;
  logic                 returned;
  logic [RESERVE_W-1:0] shown;
  logic [  COUNT_W-1:0] inflight_q;
  logic [  COUNT_W-1:0] unreleased_q;
  logic [    SUM_W-1:0] owed_q;

  assign beat_a   = rst_n && beat_valid && !beat.beat_b;
  assign beat_b   = rst_n && beat_valid && beat.beat_b;
  assign returned = credit_return != '0;
  assign shown    = beat_a ? expected_reserve(beat.sec_first, beat.sec_last) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q   <= '0;
      unreleased_q <= '0;
      owed_q       <= '0;
    end else begin
      inflight_q   <= inflight_q + COUNT_W'(beat_a) - COUNT_W'(returned);
      unreleased_q <= unreleased_q + COUNT_W'(beat_a) - COUNT_W'(pipe_release);
      owed_q       <= owed_q + SUM_W'(shown) - SUM_W'(credit_return);
    end
  end

  // ===========================================================================
  // Section order along the loop
  // ===========================================================================

  // The PRB between its beats A and B, and the last flag of the newest PRB
  // at each hand-over, so that a record starting a section can be shown to
  // meet an empty residual.
  logic   a_open_q;
  token_t a_flags_q;
  logic   push_last_q;
  logic   rel_last_q;
  logic   rec_prev_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_open_q        <= 1'b0;
      push_last_q     <= 1'b1;
      rel_last_q      <= 1'b1;
      rec_prev_last_q <= 1'b1;
    end else begin
      if (beat_a) begin
        a_open_q  <= 1'b1;
        a_flags_q <= '{first: beat.sec_first, last: beat.sec_last};
      end else if (beat_b) begin
        a_open_q <= 1'b0;
      end
      if (pipe_push) begin
        push_last_q <= beat.sec_last;
      end
      if (pipe_release) begin
        rel_last_q      <= pipe_head.last;
        rec_prev_last_q <= rel_last_q;
      end
    end
  end

  // ===========================================================================
  // Beats written against reservations
  // ===========================================================================

  // Beats each queued record made, and the count of record beats written to
  // the FIFO whose credit is still held
  logic [      1:0] cq_made_q    [CQ_DEPTH];
  logic [      1:0] ret_made_q;
  logic [SUM_W-1:0] written_q;
  logic             record_write;

  assign record_write = fifo_write && !flush_head;

  // Cycles each queued record has waited
  logic [2:0] cq_age_q[CQ_DEPTH];

  always_ff @(posedge clk) begin
    for (int k = 0; k < CQ_DEPTH; k++) begin
      if (cq_push && CQ_W'(k) == cq_wr) begin
        cq_age_q[k] <= 3'd1;
      end else if (!(&cq_age_q[k])) begin
        cq_age_q[k] <= cq_age_q[k] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cq_push) begin
      cq_made_q[cq_wr] <= rec_beats;
    end
    if (cq_pop) begin
      ret_made_q <= cq_made_q[cq_rd];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      written_q <= written_q + SUM_W'(record_write) - (returned ? SUM_W'(ret_made_q) : '0);
    end
  end

  // ===========================================================================
  // Sums over the stages
  // ===========================================================================

  logic [SUM_W-1:0] pipe_sum;
  logic [SUM_W-1:0] cq_sum;
  logic [SUM_W-1:0] cq_made_sum;
  logic [SUM_W-1:0] stage_sum;
  logic [COUNT_W:0] stage_count;
  logic             pipe_chain;
  logic             cq_fits;
  logic             cq_timely;
  logic             cq_ordered;
  logic [SUM_W-1:0] cq_buffered;

  always_comb begin
    pipe_sum    = '0;
    pipe_chain  = 1'b1;
    cq_sum      = '0;
    cq_made_sum = '0;
    cq_fits     = 1'b1;
    cq_timely   = 1'b1;
    cq_ordered  = 1'b1;
    cq_buffered = '0;

    // Pipeline tokens, oldest first
    for (int k = 0; k < PIPE_DEPTH; k++) begin
      token_t token;
      token_t older;
      token = pipe_q[PIPE_PTR_W'(pipe_rd_q+k)];
      older = pipe_q[PIPE_PTR_W'(pipe_rd_q+k-1)];
      if (k < 32'(pipe_count_q)) begin
        pipe_sum = pipe_sum + SUM_W'(expected_reserve(token.first, token.last));
        if (k > 0) begin
          pipe_chain = pipe_chain && token.first == older.last;
        end
      end
    end

    // Credit queue, oldest first. Each record owns the tally positions from
    // its target less its beats up to its target, in order and apart from
    // flush beats.
    for (int k = 0; k < CQ_DEPTH; k++) begin
      logic        [ CQ_W-1:0] slot;
      logic        [      1:0] made;
      logic        [      2:0] age;
      logic signed [TALLY_W:0] gap;
      logic signed [TALLY_W:0] prior;
      slot  = CQ_W'(cq_rd + k);
      made  = cq_made_q[slot];
      age   = cq_age_q[slot];
      gap   = $signed(TALLY_W'(cq_target[slot] - sent_tally));
      prior = $signed(TALLY_W'(cq_target[CQ_W'(slot-1'b1)] - sent_tally));
      if (k < 32'(cq_count)) begin
        cq_sum = cq_sum + SUM_W'(cq_credit[slot]);
        cq_made_sum = cq_made_sum + SUM_W'(made);
        cq_fits = cq_fits && cq_credit[slot] != '0 && made <= cq_credit[slot];
        cq_timely = cq_timely && age != '0 && age <= 3'd4 && gap + $signed({3'b000, age}) <= 6'sd4;
        cq_ordered = cq_ordered && gap <= $signed({4'b0000, occ});
        if (gap > 0) begin
          cq_buffered = cq_buffered +
              ((gap >= $signed({4'b0000, made})) ? SUM_W'(made) : SUM_W'(gap));
        end
        if (k > 0) begin
          cq_timely  = cq_timely && age + 3'd2 <= cq_age_q[CQ_W'(slot-1'b1)];
          cq_ordered = cq_ordered && gap - $signed({4'b0000, made}) >= prior;
        end
      end
    end

    stage_sum = (a_open_q ? SUM_W'(expected_reserve(a_flags_q.first, a_flags_q.last)) : '0) +
        pipe_sum + (rec_valid ? SUM_W'(rec_credit) : '0) + cq_sum + SUM_W'(credit_return);
    stage_count = (COUNT_W + 1)'(a_open_q) + (COUNT_W + 1)'(pipe_count_q)
                  + (COUNT_W + 1)'(rec_valid) + (COUNT_W + 1)'(cq_count) + (COUNT_W + 1)'(returned);
  end

  // ===========================================================================
  // Watched PRB
  // ===========================================================================

  // One PRB, chosen freely at admission, is followed to its credit return.
  // The counts of PRBs ahead of it stand in for its place in the queues.
  logic                 watch_start;
  logic                 watch_armed_q;
  logic [RESERVE_W-1:0] watch_value_q;
  logic [  COUNT_W-1:0] watch_ahead_q;
  logic [  COUNT_W-1:0] watch_queue_q;
  logic                 watch_recorded_q;
  logic [    AGE_W-1:0] watch_age_q;
  logic                 watch_release;
  logic                 credit_hit;

  assign watch_start   = beat_a && watch_pick && !watch_armed_q;
  assign watch_release = watch_armed_q && !watch_recorded_q && pipe_release && watch_queue_q == '0;
  assign credit_hit    = watch_armed_q && returned && watch_ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_armed_q    <= 1'b0;
      watch_recorded_q <= 1'b0;
    end else if (watch_start) begin
      watch_armed_q    <= 1'b1;
      watch_recorded_q <= 1'b0;
    end else if (credit_hit) begin
      watch_armed_q <= 1'b0;
    end else if (watch_release) begin
      watch_recorded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_value_q <= shown;
      watch_ahead_q <= inflight_q - COUNT_W'(returned);
      watch_queue_q <= unreleased_q - COUNT_W'(pipe_release);
      watch_age_q   <= '0;
    end else if (watch_armed_q) begin
      watch_ahead_q <= watch_ahead_q - COUNT_W'(returned);
      if (!watch_recorded_q) begin
        watch_queue_q <= watch_queue_q - COUNT_W'(pipe_release);
      end
      if (watch_release) begin
        watch_age_q <= AGE_W'(1);
      end else if (watch_recorded_q && !(&watch_age_q)) begin
        watch_age_q <= watch_age_q + 1'b1;
      end
    end
  end

  // Place of the watched record once it has left the pipeline
  logic watch_record_place;

  always_comb begin
    watch_record_place = returned && watch_ahead_q == '0 && 32'(watch_age_q) <= CREDIT_BOUND;
    if (rec_valid && 32'(watch_ahead_q) == 32'(returned) + 32'(cq_count)
        && watch_age_q == AGE_W'(1)) begin
      watch_record_place = 1'b1;
    end
    for (int k = 0; k < CQ_DEPTH; k++) begin
      if (k < 32'(cq_count) && 32'(watch_ahead_q) == 32'(returned) + k
          && 32'(cq_age_q[CQ_W'(cq_rd + k)]) + 1 == 32'(watch_age_q)) begin
        watch_record_place = 1'b1;
      end
    end
  end

  // Reservation of the PRB at a place in return order, oldest first
  logic   [RESERVE_W-1:0] watch_place_value;
  token_t                 pipe_tail;

  assign pipe_tail = pipe_q[PIPE_PTR_W'(pipe_rd_q+PIPE_PTR_W'(pipe_count_q-1'b1))];

  always_comb begin
    int unsigned place;
    place = 32'(watch_ahead_q);
    watch_place_value = '0;
    if (returned) begin
      if (place == 0) begin
        watch_place_value = credit_return;
      end
      place = place - 1;
    end
    for (int k = 0; k < CQ_DEPTH; k++) begin
      if (k < 32'(cq_count) && place == k) begin
        watch_place_value = cq_credit[CQ_W'(cq_rd+k)];
      end
    end
    place = place - 32'(cq_count);
    if (rec_valid) begin
      if (place == 0) begin
        watch_place_value = rec_credit;
      end
      place = place - 1;
    end
    for (int k = 0; k < PIPE_DEPTH; k++) begin
      if (k < 32'(pipe_count_q) && place == k) begin
        watch_place_value = expected_reserve(pipe_q[PIPE_PTR_W'(pipe_rd_q+k)].first,
                                             pipe_q[PIPE_PTR_W'(pipe_rd_q+k)].last);
      end
    end
    place = place - 32'(pipe_count_q);
    if (a_open_q && place == 0) begin
      watch_place_value = expected_reserve(a_flags_q.first, a_flags_q.last);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // FIFO room under any TREADY pattern
  a_fifo_room :
  assert property (@(posedge clk) !rst_n || !fifo_write || 32'(fifo_level) < FIFO_DEPTH);

  a_level_range :
  assert property (@(posedge clk) !rst_n || 32'(fifo_level) <= FIFO_DEPTH);

  a_reserved_range :
  assert property (@(posedge clk) !rst_n || 32'(reserved_beats) <= FIFO_DEPTH);

  a_record_fits :
  assert property (@(posedge clk) !rst_n || !rec_valid || rec_beats <= 2'(rec_credit));

  // Every reserved beat returned exactly once
  a_credit_owed :
  assert property (@(posedge clk) !rst_n || !returned || inflight_q != '0);

  a_credit_value :
  assert property (@(posedge clk) !rst_n || !credit_hit || credit_return == watch_value_q);

  a_reserved_sum :
  assert property (@(posedge clk) !rst_n || SUM_W'(reserved_beats) == owed_q + SUM_W'(shown));

  a_drained :
  assert property (@(posedge clk) !rst_n || inflight_q != '0 || beat_a || reserved_beats == '0);

  // Return bound once the record reaches the selector
  a_credit_progress :
  assert property (@(posedge clk)
    !rst_n || !watch_armed_q || !watch_recorded_q || 32'(watch_age_q) <= CREDIT_BOUND);

  // Harness queue room
  a_pipe_room :
  assert property (@(posedge clk) !rst_n || !pipe_push || 32'(pipe_count_q) < PIPE_DEPTH);

  // ===========================================================================
  // Induction lemmas
  // ===========================================================================

  // Ingress framing against the PRB between its beats
  l_phase :
  assert property (@(posedge clk)
    !rst_n || u_ingress.phase_b_q == (beat_a || (a_open_q && !beat_b)));

  l_one_open :
  assert property (@(posedge clk) !rst_n || !(beat_a && a_open_q) && (!beat_b || a_open_q));

  l_phase_flags :
  assert property (@(posedge clk)
    !rst_n || !u_ingress.phase_b_q
    || {u_ingress.first_prb_q, u_ingress.last_prb_q}
       == (beat_a ? {beat.sec_first, beat.sec_last} : a_flags_q));

  l_b_flags :
  assert property (@(posedge clk)
    !rst_n || !beat_b || {beat.sec_first, beat.sec_last} == a_flags_q);

  l_phase_state :
  assert property (@(posedge clk) !rst_n || !u_ingress.phase_b_q || state[1]);

  l_section_next :
  assert property (@(posedge clk)
    !rst_n || !state[1] || u_ingress.phase_b_q || !u_ingress.first_prb_q);

  l_section_left :
  assert property (@(posedge clk)
    !rst_n || !state[1] || (u_ingress.prbs_left_q != '0
    && u_ingress.last_prb_q == (u_ingress.prbs_left_q == PRB_W'(1))));

  // The queue depth need not be a power of two, so the pointers are bounded
  // and the pointer difference is offset by twice the depth, which keeps it
  // from wrapping before the modulo
  l_desc_queue :
  assert property (@(posedge clk)
    !rst_n || (32'(u_ingress.u_desc_queue.count_q) <= DESC_DEPTH && desc_flags_ok
    && 32'(u_ingress.u_desc_queue.write_ptr_q) < DESC_DEPTH
    && 32'(u_ingress.u_desc_queue.read_ptr_q) < DESC_DEPTH
    && (32'(u_ingress.u_desc_queue.write_ptr_q) + 2 * DESC_DEPTH
        - 32'(u_ingress.u_desc_queue.read_ptr_q) - 32'(u_ingress.u_desc_queue.count_q))
       % DESC_DEPTH == 0));

  // Section order through the pipeline and the selector
  l_chain_ingress :
  assert property (@(posedge clk)
    !rst_n || (a_open_q ? a_flags_q.first == push_last_q
              : beat_a ? beat.sec_first == push_last_q : push_last_q == !state[1]));

  l_chain_pipe :
  assert property (@(posedge clk)
    !rst_n || (pipe_chain && (pipe_count_q == '0 ? push_last_q == rel_last_q
    : pipe_head.first == rel_last_q
      && pipe_tail.last == push_last_q)));

  l_pipe_pointers :
  assert property (@(posedge clk)
    !rst_n || (32'(pipe_count_q) <= PIPE_DEPTH && (!pushed_q || !a_open_q)
    && (32'(pipe_count_q) < PIPE_DEPTH || pushed_q)
    && pipe_wr_q == PIPE_PTR_W'(pipe_rd_q + PIPE_PTR_W'(pipe_count_q))));

  l_record :
  assert property (@(posedge clk) !rst_n || !rec_valid || (rec_credit == expected_reserve(
      rec_prev_last_q, rel_last_q
  ) && u_select_pack.rec_last == rel_last_q && u_select_pack.rec_hdr_off ==
      (rec_prev_last_q ? RECORD_LEN_W'(SEC_HDR_BYTES) : '0) && u_select_pack.rec_len <=
      (rec_prev_last_q ? RECORD_LEN_W'(MAX_RECORD_BYTES) : RECORD_LEN_W
       '(MAX_RECORD_BYTES - SEC_HDR_BYTES)) && u_select_pack.rec_len > u_select_pack.rec_hdr_off));

  l_residual :
  assert property (@(posedge clk)
    !rst_n || !(rec_valid ? rec_prev_last_q : rel_last_q) || res_count == '0);

  // Room in the packer output buffer for the next record, which completes
  // at most two beats unless it ends a section
  l_buffer_room :
  assert property (@(posedge clk)
    !rst_n || (rec_valid ? occ <= (rec_prev_last_q ? 2'd2 : 2'd1) : rel_last_q || occ <= 2'd2));

  l_spacing :
  assert property (@(posedge clk) !rst_n || (released_q == rec_valid));

  // Stage sums and counts
  l_stage_sum :
  assert property (@(posedge clk) !rst_n || owed_q == stage_sum);

  l_stage_count :
  assert property (@(posedge clk)
    !rst_n || ((COUNT_W + 1)'(inflight_q) == stage_count
    && unreleased_q == COUNT_W'(a_open_q) + pipe_count_q));

  l_credit_queue :
  assert property (@(posedge clk)
    !rst_n || (32'(cq_count) <= CQ_DEPTH && cq_wr == CQ_W'(cq_rd + CQ_W'(cq_count)) && cq_fits
    && (!returned || ret_made_q <= 2'(credit_return))));

  l_credit_timing :
  assert property (@(posedge clk)
    !rst_n || (cq_timely && made_tally - sent_tally == TALLY_W'(occ)));

  // FIFO budget
  l_written :
  assert property (@(posedge clk)
    !rst_n || written_q + SUM_W'(occ) - SUM_W'(flush_head)
              == cq_made_sum + (returned ? SUM_W'(ret_made_q) : '0));

  l_buffer_records :
  assert property (@(posedge clk)
    !rst_n || (cq_ordered
    && SUM_W'(occ) - SUM_W'(flush_head) == cq_buffered));

  l_budget :
  assert property (@(posedge clk)
    !rst_n
    || 32'(fifo_level) + 32'(flush_head) + 32'(reserved_beats) <= FIFO_DEPTH + 32'(written_q));

  // A flush beat still in the packer was let out with room for one more
  // reservation beside it
  l_budget_flush :
  assert property (@(posedge clk)
    !rst_n || !flush_head || beat_a
    || 32'(fifo_level) + 32'(reserved_beats) + 4 <= FIFO_DEPTH + 32'(written_q));

  l_flush_alone :
  assert property (@(posedge clk)
    !rst_n || !flush_head || (occ == 2'd1 && !u_select_pack.u_packer_core.hdr_pending_q));

  l_flush_head_only :
  assert property (@(posedge clk) !rst_n || (!flush_second && !flush_third));

  // Watched PRB in return order
  l_watch_place :
  assert property (@(posedge clk)
    !rst_n || !watch_armed_q || (watch_ahead_q < inflight_q && watch_place_value == watch_value_q));

  l_watch_queue :
  assert property (@(posedge clk)
    !rst_n || !watch_armed_q || watch_recorded_q
    || (watch_queue_q < unreleased_q && 32'(watch_ahead_q) == 32'(watch_queue_q)
        + 32'(returned) + 32'(cq_count) + 32'(rec_valid)));

  l_watch_record :
  assert property (@(posedge clk)
    !rst_n || !watch_armed_q || !watch_recorded_q || watch_record_place);

  // ===========================================================================
  // Covers
  // ===========================================================================

  c_fifo_full :
  cover property (@(posedge clk) rst_n && fifo_write && 32'(fifo_level) == FIFO_DEPTH - 1);

  c_flush_near_full :
  cover property (@(posedge clk)
    rst_n && flush_write && 32'(fifo_level) + 32'(reserved_beats) >= FIFO_DEPTH - 3);

  c_flush_admit :
  cover property (@(posedge clk) rst_n && flush_head && beat_a);

  c_credit_three :
  cover property (@(posedge clk) rst_n && credit_hit && credit_return == RESERVE_W'(3));

  c_record_three :
  cover property (@(posedge clk) rst_n && rec_valid && rec_beats == 2'd3);

  c_credit_late :
  cover property (@(posedge clk) rst_n && credit_hit && 32'(watch_age_q) == CREDIT_BOUND);

  c_drained :
  cover property (@(posedge clk) rst_n && returned && inflight_q == COUNT_W'(1) && !beat_a);

endmodule
