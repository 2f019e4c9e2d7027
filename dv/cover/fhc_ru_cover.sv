// =============================================================================
// fhc_ru_cover.sv : test plan cover points bound into fhc_ru_top
// =============================================================================

module fhc_ru_cover
  import fhc_ru_pkg::*;
#(
    parameter  fhc_ru_cfg_t CFG       = FHC_RU_CFG_DEFAULT,
    localparam int unsigned SOURCES   = CFG.sources,
    localparam int unsigned COUNTERS  = 9 + METHODS + 5 + 6 * CFG.sources,
    localparam int unsigned COUNTER_W = CFG.counter_w,
    localparam int unsigned MODE_W    = 2,
    localparam int unsigned STATE_W   = 3,
    localparam int unsigned SUM_W     = IQ_W + 2,
    localparam int unsigned HELD_W    = $clog2(CFG.desc_depth + 1) + 1
) (
    input logic clk,
    input logic rst_n,

    // Top-level ports
    input logic                   s_axis_pkt_tvalid,
    input logic                   s_axis_pkt_tready,
    input logic [  PKT_BYTES-1:0] s_axis_pkt_tkeep,
    input logic                   s_axis_pkt_tlast,
    input logic                   m_axis_dl_tvalid,
    input logic                   m_axis_dl_tready,
    input logic                   m_axis_dl_tlast,
    input logic                   s_axis_uldesc_tvalid,
    input logic                   s_axis_uldesc_tready,
    input logic [  UL_DESC_W-1:0] s_axis_uldesc_tdata,
    input logic [    SOURCES-1:0] s_axis_src_tvalid,
    input logic [    SOURCES-1:0] s_axis_src_tready,
    input logic                   m_axis_ul_tvalid,
    input logic                   m_axis_ul_tready,
    input logic                   m_axis_ul_tlast,
    input logic                   apb_psel,
    input logic                   apb_penable,
    input logic                   apb_pwrite,
    input logic [ APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W/8-1:0] apb_pstrb,
    input logic                   apb_pready,
    input logic                   apb_pslverr,
    input logic                   irq,

    // Instance wiring of fhc_ru_top
    input ru_ctrl_t                   ctrl,
    input logic                       item_valid,
    input ru_dl_item_t                item,
    input ru_dl_evt_t                 dl_evt,
    input ru_ul_evt_t                 ul_evt,
    input logic                       issue_valid,
    input ru_ul_issue_t               issue,
    input logic         [SOURCES-1:0] head_valid,
    input logic         [SOURCES-1:0] head_mark,
    input logic         [SOURCES-1:0] head_last,
    input logic         [SOURCES-1:0] pop,
    input logic                       dl_idle,
    input logic                       ul_idle,

    // Downlink unit state that the wiring does not show
    input logic [MODE_W-1:0] unpack_mode,
    input logic              unpack_act,
    input logic              unpack_filling,
    input logic              unpack_credit_ok,
    input logic              unpack_take_header,
    input logic              unpack_fill_rest,
    input logic              unpack_hdr_short,
    input logic              unpack_empty,
    input logic              unpack_has_hdr,
    input ru_dl_evt_t        unpack_flag,
    input logic [PRB_W-1:0]  peek_start_prb,
    input logic [PRB_W-1:0]  peek_prb_count,
    input logic [SEQ_W-1:0]  peek_seq,
    input logic              seq_seen,
    input logic              seq_gap,
    input logic [7:0]        code_header,
    input logic [7:0]        code_record,
    input logic              use_header,
    input logic              step_zero_header,
    input logic              step_zero_record,
    input logic              window_open,
    input logic              window_skid_ready,
    input logic [2:0]        window_ends,
    input logic              dl_out_full,

    // Uplink unit state that the wiring does not show
    input logic [SOURCES-1:0][STATE_W-1:0] src_state,
    input logic [SOURCES-1:0]              src_discard,
    input logic [SOURCES-1:0]              src_persist,
    input logic [SOURCES-1:0]              src_paired,
    input logic [SOURCES-1:0]              src_stale_head,
    input logic [SOURCES-1:0]              src_block,
    input logic [SOURCES-1:0]              src_discard_pop,
    input logic [SOURCES-1:0]              src_early_end,
    input logic [SOURCES-1:0]              src_persist_absent,
    input logic [SOURCES-1:0]              src_made_late,
    input logic                            section_on,
    input logic [MAX_SOURCES-1:0]          section_mask,
    input logic                            section_final,
    input logic                            queue_empty,
    input logic [HELD_W-1:0]               desc_held,
    input logic                            ul_credit_ok,
    input logic                            window_counting,
    input logic                            window_expire,
    input logic                            window_second,
    input logic [WINDOW_W:0]               window_count,
    input logic [SOURCES-1:0]              src_own,
    input logic                            sum_valid,
    input logic [SHIFT_W-1:0]              sum_shift,
    input logic [BEAT_COMPS-1:0][SUM_W-1:0] sum_value,
    input logic [BEAT_COMPS-1:0]           sum_saturated,
    input logic                            ul_out_full,

    // Register unit state
    input logic                                 write_ctrl,
    input logic                                 stats_clear,
    input logic                                 slow_capture,
    input logic [COUNTERS-1:0]                  counter_hit,
    input logic [COUNTERS-1:0]                  count_event,
    input logic [COUNTERS-1:0][COUNTER_W-1:0]   count,
    input logic [16:0]                          sticky_clear,
    input logic [16:0]                          sticky_event
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // verilog_format: off
  // States by their place in the unit enums, which the Verilator build
  // cannot read through the hierarchy
  localparam logic [MODE_W-1:0]  MODE_HEADER  = MODE_W'(0);
  localparam logic [MODE_W-1:0]  MODE_TAIL    = MODE_W'(2);
  localparam logic [MODE_W-1:0]  MODE_DISCARD = MODE_W'(3);
  localparam logic [STATE_W-1:0] SRC_OUT      = STATE_W'(0);
  localparam logic [STATE_W-1:0] SRC_WAIT     = STATE_W'(1);
  localparam logic [STATE_W-1:0] SRC_ABSENT   = STATE_W'(3);

  localparam logic [MAX_SOURCES-1:0] ALL_SOURCES = MAX_SOURCES'((1 << SOURCES) - 1);
  localparam logic [PRB_W:0]         PRB_LIMIT   = (PRB_W + 1)'(CFG.prb_limit);
  localparam logic [HELD_W-1:0]      QUEUE_DEPTH = HELD_W'(CFG.desc_depth);
  localparam logic [SUM_W-1:0]       SUM_LOWEST  = SUM_W'(-131072);
  localparam logic [SUM_W-1:0]       SUM_HIGHEST = SUM_W'(131068);
  // verilog_format: on

  logic pkt_take;
  logic dl_take;
  logic desc_take;
  logic ul_take;
  logic apb_done;
  logic item_valid_q;
  logic item_valid_q2;
  logic dl_take_q;
  logic issue_last_q;
  logic dl_busy_q;
  logic ul_busy_q;

  logic [SOURCES-1:0] src_block_q;
  logic [SOURCES-1:0] head_valid_q;

  assign pkt_take  = s_axis_pkt_tvalid & s_axis_pkt_tready;
  assign dl_take   = m_axis_dl_tvalid & m_axis_dl_tready;
  assign desc_take = s_axis_uldesc_tvalid & s_axis_uldesc_tready;
  assign ul_take   = m_axis_ul_tvalid & m_axis_ul_tready;
  assign apb_done  = apb_psel & apb_penable & apb_pready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q  <= 1'b0;
      item_valid_q2 <= 1'b0;
      dl_take_q     <= 1'b0;
      issue_last_q  <= 1'b0;
      src_block_q   <= '0;
      head_valid_q  <= '0;
    end else begin
      item_valid_q  <= item_valid;
      item_valid_q2 <= item_valid_q;
      dl_take_q     <= dl_take;
      issue_last_q  <= issue_valid && issue.last;
      src_block_q   <= src_block;
      head_valid_q  <= head_valid;
    end
  end

  // Sampled without reset, so that the reset covers see the traffic that
  // the reset cut. The initial values keep the first reset from counting.
  initial begin
    dl_busy_q = 1'b0;
    ul_busy_q = 1'b0;
  end

  always @(posedge clk) begin
    dl_busy_q <= rst_n && !dl_idle;
    ul_busy_q <= rst_n && !ul_idle;
  end

  // Record header byte of the decision and its field
  logic [7:0]          code;
  logic [METHOD_W-1:0] code_method;
  logic [PARAM_W-1:0]  code_param;
  logic                code_step_zero;
  logic [METHOD_W-1:0] item_method;
  logic [PARAM_W-1:0]  item_param;
  logic                item_bfp;
  logic [PRB_W:0]      peek_range_end;

  assign code           = use_header ? code_header : code_record;
  assign code_method    = code[7:4];
  assign code_param     = code[3:0];
  assign code_step_zero = use_header ? step_zero_header : step_zero_record;
  assign item_method    = item.method;
  assign item_param     = item.param;
  assign item_bfp       = item_method >= METHOD_BFP8 && item_method <= METHOD_BFP14;
  assign peek_range_end = (PRB_W + 1)'(peek_start_prb) + (PRB_W + 1)'(peek_prb_count);

  // Descriptor fields at the port
  ru_ul_desc_t    desc;
  logic [PRB_W:0] desc_range_end;

  assign desc           = ru_ul_desc_t'(s_axis_uldesc_tdata);
  assign desc_range_end = (PRB_W + 1)'(desc.start_prb) + (PRB_W + 1)'(desc.prb_count);

  // Source states
  logic [SOURCES-1:0] src_wait;
  logic [SOURCES-1:0] src_absent;
  logic [SOURCES-1:0] src_out;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      src_wait[s]   = src_state[s] == SRC_WAIT;
      src_absent[s] = src_state[s] == SRC_ABSENT;
      src_out[s]    = src_state[s] == SRC_OUT;
    end
  end

  // The window count reaches CTRL.WINDOW in this cycle if a source still
  // blocks, and a blocking source's beat has just reached its head
  logic window_due;
  logic blocker_arrives;

  assign window_due = section_on && ul_credit_ok && head_valid != '0
                    && (WINDOW_W + 2)'(window_count) + 1'b1 >= (WINDOW_W + 2)'(ctrl.window);
  assign blocker_arrives = (src_block_q & head_valid & ~head_valid_q) != '0;

  // Sums at the ends of the range, which the shift of 2 brings back inside it
  logic extreme_sum;

  always_comb begin
    extreme_sum = 1'b0;
    for (int j = 0; j < BEAT_COMPS; j++) begin
      extreme_sum |= sum_value[j] == SUM_LOWEST || sum_value[j] == SUM_HIGHEST;
    end
  end

  // Ties of the rounding, split by the direction that the even rule takes
  logic tie_up;
  logic tie_down;

  always_comb begin
    tie_up   = 1'b0;
    tie_down = 1'b0;
    for (int j = 0; j < BEAT_COMPS; j++) begin
      if (sum_shift == 2'd1 && sum_value[j][0]) begin
        tie_up   |= sum_value[j][1];
        tie_down |= !sum_value[j][1];
      end
      if (sum_shift == 2'd2 && sum_value[j][1:0] == 2'b10) begin
        tie_up   |= sum_value[j][2];
        tie_down |= !sum_value[j][2];
      end
    end
  end

  // Counters about to wrap, and counter reads in an increment cycle
  logic counter_wrap;
  logic read_on_increment;

  always_comb begin
    counter_wrap = 1'b0;
    for (int k = 0; k < COUNTERS; k++) begin
      counter_wrap |= count_event[k] && count[k] == '1;
    end
  end

  assign read_on_increment = slow_capture && (counter_hit & count_event) != '0;

  // Labels stay on the line of their cover property, where the coverage
  // report finds them, so the formatter leaves these sections alone.
  // verilog_format: off

  // ===========================================================================
  // Packet port
  // ===========================================================================

  c_pkt_beat : cover property (@(posedge clk) disable iff (!rst_n) pkt_take);
  c_pkt_last : cover property (@(posedge clk) disable iff (!rst_n) pkt_take && s_axis_pkt_tlast);
  c_pkt_partial_inside : cover property (@(posedge clk) disable iff (!rst_n)
    pkt_take && !s_axis_pkt_tlast && s_axis_pkt_tkeep != '1 && s_axis_pkt_tkeep != '0);
  c_pkt_empty_beat : cover property (@(posedge clk) disable iff (!rst_n)
    pkt_take && s_axis_pkt_tkeep == '0);
  c_pkt_window_full : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_pkt_tvalid && !window_skid_ready);
  c_pkt_held_disabled : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_pkt_tvalid && !ctrl.dl_enable && !window_open);
  c_pkt_ends_disabled : cover property (@(posedge clk) disable iff (!rst_n)
    pkt_take && s_axis_pkt_tlast && window_open && !ctrl.dl_enable);
  c_window_packets_queued : cover property (@(posedge clk) disable iff (!rst_n)
    window_ends >= 3'd2);

  // ===========================================================================
  // Methods
  // ===========================================================================

  c_method_pass : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && item_method == METHOD_PASS);
  c_method_bfp8 : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && item_method == METHOD_BFP8);
  c_method_bfp9 : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && item_method == METHOD_BFP9);
  c_method_bfp12 : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && item_method == METHOD_BFP12);
  c_method_bfp14 : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && item_method == METHOD_BFP14);
  c_method_mulaw8 : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && item_method == METHOD_MULAW8);
  c_method_mulaw10 : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && item_method == METHOD_MULAW10);
  c_method_mod : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && item_method == METHOD_MOD);
  c_bfp_exponent_0 : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && item_bfp && item_param == '0);
  c_bfp_exponent_9 : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && item_bfp && item_param == PARAM_W'(BFP_MAX_EXPONENT));
  c_mulaw_shift_0 : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && (item_method == METHOD_MULAW8 || item_method == METHOD_MULAW10)
    && item_param == '0);
  c_mulaw_shift_15 : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && (item_method == METHOD_MULAW8 || item_method == METHOD_MULAW10)
    && item_param == '1);
  c_mod_bits_1 : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && item_method == METHOD_MOD && item_param == PARAM_W'(1));
  c_mod_bits_5 : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && !item.fill && item_method == METHOD_MOD && item_param == PARAM_W'(MOD_MAX_BITS));
  c_items_full_rate : cover property (@(posedge clk) disable iff (!rst_n)
    item_valid && item_valid_q2);
  c_dl_saturated : cover property (@(posedge clk) disable iff (!rst_n) dl_evt.saturated);

  // ===========================================================================
  // Sections and sequence numbers
  // ===========================================================================

  c_section_one_prb : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_take_header && peek_prb_count == PRB_W'(1));
  c_section_at_limit : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_take_header && peek_range_end == PRB_LIMIT);
  c_section_max_length : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_take_header && peek_prb_count == PRB_W'(CFG.prb_limit));
  c_seq_first : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_take_header && !seq_seen);
  c_seq_next : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_take_header && seq_seen && !seq_gap);
  c_seq_wrap : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_take_header && seq_seen && !seq_gap && peek_seq == '0);
  c_seq_gap : cover property (@(posedge clk) disable iff (!rst_n) dl_evt.seq_gap);

  // ===========================================================================
  // Packet errors
  // ===========================================================================

  c_header_count_zero : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.bad_header && !unpack_hdr_short && peek_prb_count == '0);
  c_header_range_over : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.bad_header && !unpack_hdr_short && peek_prb_count != '0
    && peek_range_end > PRB_LIMIT);
  c_header_cut : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.bad_header && unpack_hdr_short);
  c_header_tkeep : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.tkeep && unpack_hdr_short);
  c_record_bad_method : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.bad_record && code_method >= METHOD_W'(METHODS));
  c_record_bad_param : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.bad_record && code_method < METHOD_W'(METHODS)
    && !(code_method == METHOD_MOD && code_step_zero));
  c_record_mod_step_zero : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.bad_record && code_method == METHOD_MOD && code_step_zero
    && code_param != '0 && code_param <= PARAM_W'(MOD_MAX_BITS));
  c_record_bad_first : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.bad_record && unpack_take_header);
  c_record_bad_later : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.bad_record && !unpack_take_header);
  c_packet_short_partial : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.short_packet && !unpack_empty);
  c_packet_short_at_record : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.short_packet && unpack_empty);
  c_packet_short_first : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.short_packet && unpack_take_header);
  c_packet_long_at_record : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.long_packet && unpack_mode != MODE_TAIL);
  c_packet_long_later : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.long_packet && unpack_mode == MODE_TAIL);
  c_tkeep_in_section : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.tkeep && unpack_fill_rest);
  c_tkeep_after_section : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_act && unpack_flag.tkeep && !unpack_fill_rest && !unpack_hdr_short);
  c_discard_waits : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_mode == MODE_DISCARD && !unpack_act);
  c_tail_waits : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_mode == MODE_TAIL && !unpack_act);

  // ===========================================================================
  // Zero fill, credits and output
  // ===========================================================================

  c_fill_prb : cover property (@(posedge clk) disable iff (!rst_n) dl_evt.prb && dl_evt.fill);
  c_fill_waits_credit : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_filling && !unpack_credit_ok);
  c_header_waits_fill : cover property (@(posedge clk) disable iff (!rst_n)
    unpack_mode == MODE_HEADER && unpack_filling && unpack_has_hdr);
  c_dl_credits_out : cover property (@(posedge clk) disable iff (!rst_n) !unpack_credit_ok);
  c_dl_out_held : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_dl_tvalid && !m_axis_dl_tready);
  c_dl_out_held_full : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_dl_tvalid && !m_axis_dl_tready && dl_out_full);
  c_dl_out_back_to_back : cover property (@(posedge clk) disable iff (!rst_n)
    dl_take && dl_take_q);
  c_dl_section_end : cover property (@(posedge clk) disable iff (!rst_n)
    dl_take && m_axis_dl_tlast);

  // ===========================================================================
  // Descriptors
  // ===========================================================================

  c_desc_taken : cover property (@(posedge clk) disable iff (!rst_n) desc_take);
  c_desc_queue_full : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_uldesc_tvalid && desc_held == QUEUE_DEPTH);
  c_desc_held_disabled : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_uldesc_tvalid && !ctrl.ul_enable);
  c_desc_reserved_set : cover property (@(posedge clk) disable iff (!rst_n)
    desc_take && desc.reserved != '0);
  c_desc_mask_zero : cover property (@(posedge clk) disable iff (!rst_n)
    desc_take && desc.mask == '0);
  c_desc_mask_unbuilt : cover property (@(posedge clk) disable iff (!rst_n)
    desc_take && (desc.mask & ~ALL_SOURCES) != '0);
  c_desc_count_zero : cover property (@(posedge clk) disable iff (!rst_n)
    desc_take && desc.prb_count == '0);
  c_desc_range_over : cover property (@(posedge clk) disable iff (!rst_n)
    desc_take && desc.prb_count != '0 && desc_range_end > PRB_LIMIT);
  c_desc_shift_over : cover property (@(posedge clk) disable iff (!rst_n)
    desc_take && desc.shift > 2'd2);
  c_desc_at_limit : cover property (@(posedge clk) disable iff (!rst_n)
    desc_take && desc_range_end == PRB_LIMIT);
  c_desc_dropped : cover property (@(posedge clk) disable iff (!rst_n) ul_evt.invalid);
  c_ul_disabled_queued : cover property (@(posedge clk) disable iff (!rst_n)
    !ctrl.ul_enable && section_on && !queue_empty);

  // ===========================================================================
  // Pairing
  // ===========================================================================

  c_paired : cover property (@(posedge clk) disable iff (!rst_n)
    issue_valid && (src_wait & src_paired) != '0);
  c_lost : cover property (@(posedge clk) disable iff (!rst_n) ul_evt.lost != '0);
  c_stale : cover property (@(posedge clk) disable iff (!rst_n) ul_evt.stale != '0);
  c_stale_one_beat : cover property (@(posedge clk) disable iff (!rst_n)
    (src_wait & src_stale_head & head_last) != '0);
  c_unmarked : cover property (@(posedge clk) disable iff (!rst_n) ul_evt.unmarked != '0);
  c_short_by_last : cover property (@(posedge clk) disable iff (!rst_n)
    issue_valid && !section_final && (pop & head_last & ~src_discard_pop) != '0);
  c_short_by_mark : cover property (@(posedge clk) disable iff (!rst_n) src_early_end != '0);
  c_long : cover property (@(posedge clk) disable iff (!rst_n) ul_evt.long_section != '0);
  c_discard_to_last : cover property (@(posedge clk) disable iff (!rst_n)
    (src_discard & src_discard_pop & head_last) != '0);
  c_discard_to_mark : cover property (@(posedge clk) disable iff (!rst_n)
    (src_discard & head_valid & head_mark) != '0);
  c_discard_past_section : cover property (@(posedge clk) disable iff (!rst_n)
    (src_discard & src_out & src_discard_pop) != '0);
  c_outside_mask_kept : cover property (@(posedge clk) disable iff (!rst_n)
    section_on && (src_out & ~src_discard & head_valid) != '0);
  c_all_sources_add : cover property (@(posedge clk) disable iff (!rst_n)
    issue_valid && issue.add == ALL_SOURCES);
  c_fill_beat : cover property (@(posedge clk) disable iff (!rst_n)
    issue_valid && issue.user.fill && !issue.user.mark);
  c_zero_section : cover property (@(posedge clk) disable iff (!rst_n) ul_evt.zero_section);
  c_sections_back_to_back : cover property (@(posedge clk) disable iff (!rst_n)
    issue_valid && issue.user.mark && issue_last_q);

  // ===========================================================================
  // Window and absence
  // ===========================================================================

  c_window_counts : cover property (@(posedge clk) disable iff (!rst_n) window_counting);
  c_window_expiry : cover property (@(posedge clk) disable iff (!rst_n) src_made_late != '0);
  c_window_zero : cover property (@(posedge clk) disable iff (!rst_n)
    window_expire && ctrl.window == '0);
  c_window_below_count : cover property (@(posedge clk) disable iff (!rst_n)
    window_counting && ctrl.window != '0 && window_count >= ctrl.window);
  c_window_written_in_count : cover property (@(posedge clk) disable iff (!rst_n)
    write_ctrl && window_count != '0);
  c_expiry_head_arrives : cover property (@(posedge clk) disable iff (!rst_n)
    window_due && blocker_arrives);
  c_expiry_masked_silent : cover property (@(posedge clk) disable iff (!rst_n)
    window_expire && (head_valid & section_mask[SOURCES-1:0]) == '0);
  c_expiry_in_stale_discard : cover property (@(posedge clk) disable iff (!rst_n)
    (src_made_late & src_discard) != '0);
  c_absent_discards : cover property (@(posedge clk) disable iff (!rst_n)
    (src_absent & src_discard_pop) != '0);
  c_second_expiry : cover property (@(posedge clk) disable iff (!rst_n) window_second);
  c_second_expiry_head_beat : cover property (@(posedge clk) disable iff (!rst_n)
    window_second && (src_made_late & head_valid) != '0);
  c_second_expiry_in_stale_discard : cover property (@(posedge clk) disable iff (!rst_n)
    window_second && (src_made_late & src_discard) != '0);
  c_absent_junk_counted : cover property (@(posedge clk) disable iff (!rst_n)
    (src_absent & src_discard_pop & ~head_mark & ~src_own & ~src_discard) != '0);
  c_absent_own_section : cover property (@(posedge clk) disable iff (!rst_n)
    (src_absent & src_discard_pop & src_own) != '0);
  c_absent_stops_at_mark : cover property (@(posedge clk) disable iff (!rst_n)
    (src_absent & head_valid & head_mark & ~src_paired) != '0);
  c_persist_absent : cover property (@(posedge clk) disable iff (!rst_n)
    src_persist_absent != '0);
  c_persist_ends : cover property (@(posedge clk) disable iff (!rst_n)
    (src_persist & head_valid) != '0);

  // ===========================================================================
  // Combining and output
  // ===========================================================================

  c_ul_saturated_shift_0 : cover property (@(posedge clk) disable iff (!rst_n)
    sum_valid && sum_saturated != '0 && sum_shift == 2'd0);
  c_ul_saturated_shift_1 : cover property (@(posedge clk) disable iff (!rst_n)
    sum_valid && sum_saturated != '0 && sum_shift == 2'd1);
  c_ul_extreme_shift_2 : cover property (@(posedge clk) disable iff (!rst_n)
    sum_valid && extreme_sum && sum_shift == 2'd2);
  c_round_tie_up : cover property (@(posedge clk) disable iff (!rst_n) sum_valid && tie_up);
  c_round_tie_down : cover property (@(posedge clk) disable iff (!rst_n) sum_valid && tie_down);
  c_ul_credits_out : cover property (@(posedge clk) disable iff (!rst_n) !ul_credit_ok);
  c_ul_out_held : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_ul_tvalid && !m_axis_ul_tready);
  c_ul_out_held_full : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_ul_tvalid && !m_axis_ul_tready && ul_out_full);
  c_ul_section_end : cover property (@(posedge clk) disable iff (!rst_n)
    ul_take && m_axis_ul_tlast);
  c_src_fifo_full : cover property (@(posedge clk) disable iff (!rst_n)
    (s_axis_src_tvalid & ~s_axis_src_tready) != '0);

  // ===========================================================================
  // Registers and reset
  // ===========================================================================

  c_apb_write : cover property (@(posedge clk) disable iff (!rst_n) apb_done && apb_pwrite);
  c_apb_write_strobed : cover property (@(posedge clk) disable iff (!rst_n)
    apb_done && apb_pwrite && apb_pstrb != '1 && apb_pstrb != '0);
  c_apb_read : cover property (@(posedge clk) disable iff (!rst_n)
    apb_done && !apb_pwrite && apb_paddr < 12'h100);
  c_apb_counter_read : cover property (@(posedge clk) disable iff (!rst_n)
    apb_done && !apb_pwrite && apb_paddr >= 12'h100 && !apb_pslverr);
  c_apb_error : cover property (@(posedge clk) disable iff (!rst_n) apb_done && apb_pslverr);
  c_irq : cover property (@(posedge clk) disable iff (!rst_n) irq);
  c_stats_clear : cover property (@(posedge clk) disable iff (!rst_n) stats_clear);
  c_stats_clear_meets_event : cover property (@(posedge clk) disable iff (!rst_n)
    stats_clear && count_event != '0);
  c_sticky_clear_meets_event : cover property (@(posedge clk) disable iff (!rst_n)
    (sticky_clear & sticky_event) != '0);
  c_counter_wrap : cover property (@(posedge clk) disable iff (!rst_n) counter_wrap);
  c_read_on_increment : cover property (@(posedge clk) disable iff (!rst_n) read_on_increment);
  c_reset_in_packet : cover property (@(posedge clk) !rst_n && dl_busy_q);
  c_reset_in_section : cover property (@(posedge clk) !rst_n && ul_busy_q);
  // verilog_format: on

endmodule

bind fhc_ru_top fhc_ru_cover #(
    .CFG(CFG)
) u_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axis_pkt_tvalid   (s_axis_pkt_tvalid),
    .s_axis_pkt_tready   (s_axis_pkt_tready),
    .s_axis_pkt_tkeep    (s_axis_pkt_tkeep),
    .s_axis_pkt_tlast    (s_axis_pkt_tlast),
    .m_axis_dl_tvalid    (m_axis_dl_tvalid),
    .m_axis_dl_tready    (m_axis_dl_tready),
    .m_axis_dl_tlast     (m_axis_dl_tlast),
    .s_axis_uldesc_tvalid(s_axis_uldesc_tvalid),
    .s_axis_uldesc_tready(s_axis_uldesc_tready),
    .s_axis_uldesc_tdata (s_axis_uldesc_tdata),
    .s_axis_src_tvalid   (s_axis_src_tvalid),
    .s_axis_src_tready   (s_axis_src_tready),
    .m_axis_ul_tvalid    (m_axis_ul_tvalid),
    .m_axis_ul_tready    (m_axis_ul_tready),
    .m_axis_ul_tlast     (m_axis_ul_tlast),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_paddr           (apb_paddr),
    .apb_pstrb           (apb_pstrb),
    .apb_pready          (apb_pready),
    .apb_pslverr         (apb_pslverr),
    .irq                 (irq),
    .ctrl                (ctrl),
    .item_valid          (item_valid),
    .item                (item),
    .dl_evt              (dl_evt),
    .ul_evt              (ul_evt),
    .issue_valid         (issue_valid),
    .issue               (issue),
    .head_valid          (head_valid),
    .head_mark           (head_mark),
    .head_last           (head_last),
    .pop                 (pop),
    .dl_idle             (dl_idle),
    .ul_idle             (ul_idle),
    .unpack_mode         (u_unpack.mode_q),
    .unpack_act          (u_unpack.act),
    .unpack_filling      (u_unpack.filling_q),
    .unpack_credit_ok    (u_unpack.credit_ok),
    .unpack_take_header  (u_unpack.take_header),
    .unpack_fill_rest    (u_unpack.fill_rest),
    .unpack_hdr_short    (u_unpack.header_short),
    .unpack_empty        (u_unpack.empty),
    .unpack_has_hdr      (u_unpack.peek_has_header_q),
    .unpack_flag         (u_unpack.flag),
    .peek_start_prb      (u_unpack.peek_header_q.start_prb),
    .peek_prb_count      (u_unpack.peek_header_q.prb_count),
    .peek_seq            (u_unpack.peek_header_q.seq),
    .seq_seen            (u_unpack.seq_seen_q[u_unpack.peek_header_q.stream]),
    .seq_gap             (u_unpack.seq_gap),
    .code_header         (u_unpack.head_bytes[SECTION_HDR_BYTES]),
    .code_record         (u_unpack.head_bytes[0]),
    .use_header          (u_unpack.use_header),
    .step_zero_header    (u_unpack.peek_header_q.step == '0),
    .step_zero_record    (u_unpack.section_step_zero_q),
    .window_open         (u_unpack.u_window.open_q),
    .window_skid_ready   (u_unpack.u_window.skid_ready),
    .window_ends         (3'(u_unpack.u_window.ends_count)),
    .dl_out_full         (u_dl_out.full),
    .src_state           (u_align.state_q),
    .src_discard         (u_align.discard_q),
    .src_persist         (u_align.persist_q),
    .src_paired          (u_align.paired),
    .src_stale_head      (u_align.stale_head),
    .src_block           (u_align.block),
    .src_discard_pop     (u_align.discard_pop),
    .src_early_end       (u_align.early_end),
    .src_persist_absent  (u_align.persist_absent),
    .src_made_late       (u_align.made_late),
    .section_on          (u_align.section_on),
    .section_mask        (u_align.cur_q.mask),
    .section_final       (u_align.final_q),
    .queue_empty         (u_align.queue_empty),
    .desc_held           (u_align.held),
    .ul_credit_ok        (u_align.credit_ok),
    .window_counting     (u_align.counting),
    .window_expire       (u_align.expire),
    .window_second       (u_align.second_expiry),
    .window_count        (u_align.count_q),
    .src_own             (u_align.own_q),
    .sum_valid           (u_sum.valid_c),
    .sum_shift           (u_sum.meta_c.shift),
    .sum_value           (u_sum.sum_c),
    .sum_saturated       (u_sum.saturated),
    .ul_out_full         (u_sum.fifo_full),
    .write_ctrl          (u_regs.write_ctrl),
    .stats_clear         (u_regs.stats_clear_q),
    .slow_capture        (u_regs.slow_capture),
    .counter_hit         (u_regs.counter_hit),
    .count_event         (u_regs.count_event_q),
    .count               (u_regs.count_q),
    .sticky_clear        (u_regs.sticky_clear),
    .sticky_event        (u_regs.sticky_event)
);
