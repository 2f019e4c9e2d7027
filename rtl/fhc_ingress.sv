// =============================================================================
// fhc_ingress.sv : sample and descriptor ingress, section framing
// =============================================================================

module fhc_ingress
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG    = FHC_CFG_DEFAULT,
    parameter type      desc_t = fhc_desc_t,
    parameter type      beat_t = fhc_beat_t
) (
    input logic clk,
    input logic rst_n,

    // Sample ingress
    input  logic                 s_axis_iq_tvalid,
    output logic                 s_axis_iq_tready,
    input  logic [IQ_DATA_W-1:0] s_axis_iq_tdata,
    input  logic [IQ_USER_W-1:0] s_axis_iq_tuser,
    input  logic                 s_axis_iq_tlast,

    // Section descriptors
    input  logic                   s_axis_desc_tvalid,
    output logic                   s_axis_desc_tready,
    input  logic [DESC_DATA_W-1:0] s_axis_desc_tdata,

    // Registers
    input fhc_ctrl_t ctrl,

    // Egress credit
    input  logic [FIFO_LEVEL_W-1:0] fifo_level,
    input  logic [RESERVE_W-1:0]    credit_return,
    output logic [RESERVED_W-1:0]   reserved_beats,

    // Beats to the PRB exponent unit
    output logic  beat_valid,
    output beat_t beat,

    output fhc_err_evt_t err_evt,
    output logic         busy
);

  // ===========================================================================
  // Local types and constants
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned MARK_BIT   = 0;
  localparam int unsigned TAG_LSB    = 1;
  localparam int unsigned SUM_W      = RESERVED_W + 2;
  localparam int unsigned LIMIT_W    = PRB_W + 1;
  localparam int unsigned QAM_MIN    = 1;
  localparam int unsigned QAM_MAX    = 5;
  localparam int unsigned DESC_CNT_W = $clog2(CFG.desc_fifo_depth + 1);
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned HELD_W     = DESC_CNT_W + 1;
  localparam int unsigned HELD_LIMIT = 2 ** (IQ_TAG_W - 1) - 1;

  localparam logic [SUM_W-1:0]   EGRESS_DEPTH = SUM_W'(CFG.egress_fifo_depth);
  localparam logic [LIMIT_W-1:0] PRB_LIMIT    = LIMIT_W'(CFG.prb_limit);
  // verilog_format: on

  // A reset discards every descriptor held here, and the master may drop one
  // more. The tag rule recovers only while that stays within half the tag
  // space, so the queue and the skid together must not exceed HELD_LIMIT.
  if (CFG.desc_fifo_depth + SKID_DEPTH > HELD_LIMIT) begin : g_window_check
    $error(
        "descriptor queue of %0d and skid of %0d exceed the tag window of %0d",
        CFG.desc_fifo_depth,
        SKID_DEPTH,
        HELD_LIMIT
    );
  end

  typedef struct packed {
    logic                 last;
    logic [IQ_USER_W-1:0] user;
    logic [IQ_DATA_W-1:0] data;
  } iq_beat_t;

  typedef struct packed {
    desc_t desc;
    logic  count_zero;
    logic  count_one;
    logic  invalid;
  } queued_desc_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DISCARD,
    ST_SECTION,
    ST_FILL
  } state_e;

  // ===========================================================================
  // Input skid buffers
  // ===========================================================================

  iq_beat_t iq_in;
  iq_beat_t iq_head;
  logic     iq_valid;
  logic     iq_pop;

  assign iq_in = '{last: s_axis_iq_tlast, user: s_axis_iq_tuser, data: s_axis_iq_tdata};

  fhc_skid #(
      .data_t(iq_beat_t)
  ) u_iq_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axis_iq_tvalid),
      .in_ready (s_axis_iq_tready),
      .in_data  (iq_in),
      .out_valid(iq_valid),
      .out_ready(iq_pop),
      .out_data (iq_head)
  );

  desc_t desc_in;
  logic  desc_in_valid;
  logic  desc_in_ready;

  fhc_skid #(
      .data_t(desc_t)
  ) u_desc_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axis_desc_tvalid),
      .in_ready (s_axis_desc_tready),
      .in_data  (desc_t'(s_axis_desc_tdata)),
      .out_valid(desc_in_valid),
      .out_ready(desc_in_ready),
      .out_data (desc_in)
  );

  // ===========================================================================
  // Descriptor check and queue
  // ===========================================================================

  queued_desc_t                  desc_checked;
  queued_desc_t                  head;
  logic                          queue_full;
  logic                          queue_empty;
  logic         [DESC_CNT_W-1:0] queue_count;
  logic                          desc_push;
  logic                          desc_pop;
  logic         [   LIMIT_W-1:0] prb_end;
  logic                          mod_bad;

  assign prb_end = LIMIT_W'(desc_in.start_prb) + LIMIT_W'(desc_in.prb_count);
  assign mod_bad = desc_in.mask[CAND_MOD]
                 & ((desc_in.qam_bits < QAM_W'(QAM_MIN))
                 |  (desc_in.qam_bits > QAM_W'(QAM_MAX))
                 |  (desc_in.step == '0));

  always_comb begin
    desc_checked.desc       = desc_in;
    desc_checked.count_zero = (desc_in.prb_count == '0);
    desc_checked.count_one  = (desc_in.prb_count == PRB_W'(1));
    desc_checked.invalid    = (prb_end > PRB_LIMIT) | mod_bad;
  end

  assign desc_in_ready = ~queue_full;
  assign desc_push = desc_in_valid & ~queue_full;

  fhc_fifo #(
      .data_t(queued_desc_t),
      .DEPTH (CFG.desc_fifo_depth)
  ) u_desc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (desc_push),
      .push_data(desc_checked),
      .pop      (desc_pop),
      .head     (head),
      .full     (queue_full),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  // ===========================================================================
  // Join decode
  // ===========================================================================

  logic                head_valid;
  logic                head_zero;
  logic                beat_marked;
  logic [IQ_TAG_W-1:0] tag_diff;
  logic                tag_paired;
  logic                tag_orphan_desc;
  logic                head_enabled;

  assign head_valid      = ~queue_empty;
  assign head_zero       = head_valid & head.count_zero;
  assign beat_marked     = iq_head.user[MARK_BIT];
  assign tag_diff        = iq_head.user[TAG_LSB+:IQ_TAG_W] - head.desc.tag;
  assign tag_paired      = (tag_diff == '0);
  assign tag_orphan_desc = ~tag_diff[IQ_TAG_W-1] & ~tag_paired;
  assign head_enabled    = ctrl.stream_enable[head.desc.stream];

  // ===========================================================================
  // Credit admission
  // ===========================================================================

  // Section registers
  state_e                    state_q;
  state_e                    state_next;
  logic                      phase_b_q;
  logic                      first_prb_q;
  logic                      last_prb_q;
  logic     [     PRB_W-1:0] prbs_left_q;
  fhc_sec_t                  sec_q;
  logic     [RESERVED_W-1:0] reserved_q;

  // Room for the next PRB
  logic     [ RESERVE_W-1:0] start_reserve;
  logic     [ RESERVE_W-1:0] next_reserve;
  logic     [     SUM_W-1:0] level_sum;
  logic                      start_room;
  logic                      next_room;

  assign start_reserve = fhc_reserve_beats(1'b1, head.count_one);
  assign next_reserve  = fhc_reserve_beats(first_prb_q, last_prb_q);
  assign level_sum     = SUM_W'(fifo_level) + SUM_W'(reserved_q);
  assign start_room    = (level_sum + SUM_W'(start_reserve)) <= EGRESS_DEPTH;
  assign next_room     = (level_sum + SUM_W'(next_reserve)) <= EGRESS_DEPTH;

  // ===========================================================================
  // Framing control
  // ===========================================================================

  logic         emit;
  logic         emit_zero;
  logic         sec_start;
  logic         join_pop;
  logic         sec_end;
  fhc_err_evt_t evt;

  assign sec_end = phase_b_q & last_prb_q;

  always_comb begin
    state_next       = state_q;
    iq_pop           = 1'b0;
    join_pop         = 1'b0;
    emit             = 1'b0;
    emit_zero        = 1'b0;
    sec_start        = 1'b0;
    evt              = '0;

    // Count-0 descriptors leave the queue head on their own
    evt.invalid_desc = head_zero;

    unique case (state_q)
      ST_IDLE, ST_DISCARD: begin
        if (iq_valid && !beat_marked) begin
          iq_pop = 1'b1;
          if (state_q == ST_IDLE) begin
            evt.unmarked_beat = 1'b1;
          end else if (iq_head.last) begin
            state_next = ST_IDLE;
          end
        end else if (iq_valid && ctrl.global_enable && head_valid && !head.count_zero) begin
          if (tag_paired) begin
            if (head.invalid || !head_enabled) begin
              join_pop         = 1'b1;
              iq_pop           = 1'b1;
              evt.invalid_desc = head.invalid;
              evt.disabled_sec = ~head.invalid;
              state_next       = iq_head.last ? ST_IDLE : ST_DISCARD;
            end else if (start_room) begin
              join_pop      = 1'b1;
              iq_pop        = 1'b1;
              emit          = 1'b1;
              sec_start     = 1'b1;
              evt.short_sec = iq_head.last;
              state_next    = iq_head.last ? ST_FILL : ST_SECTION;
            end
          end else if (tag_orphan_desc) begin
            join_pop        = 1'b1;
            evt.orphan_desc = 1'b1;
          end else begin
            iq_pop         = 1'b1;
            evt.orphan_sec = 1'b1;
            state_next     = iq_head.last ? ST_IDLE : ST_DISCARD;
          end
        end
      end

      // A marked beat closes the open section and waits for the next join
      ST_SECTION: begin
        if (iq_valid && beat_marked) begin
          evt.short_sec = 1'b1;
          state_next    = ST_FILL;
        end else if (iq_valid && (phase_b_q || next_room)) begin
          iq_pop = 1'b1;
          emit   = 1'b1;
          if (sec_end) begin
            evt.long_sec = ~iq_head.last;
            state_next   = iq_head.last ? ST_IDLE : ST_DISCARD;
          end else if (iq_head.last) begin
            evt.short_sec = 1'b1;
            state_next    = ST_FILL;
          end
        end
      end

      ST_FILL: begin
        if (phase_b_q || next_room) begin
          emit      = 1'b1;
          emit_zero = 1'b1;
          if (sec_end) begin
            state_next = ST_IDLE;
          end
        end
      end

      default: state_next = ST_IDLE;
    endcase
  end

  assign desc_pop = head_zero | join_pop;

  // ===========================================================================
  // Stream context
  // ===========================================================================

  logic     [SEQ_W-1:0] seq_q    [NUM_STREAMS];
  fhc_sec_t             head_sec;

  always_comb begin
    head_sec.stream    = head.desc.stream;
    head_sec.start_prb = head.desc.start_prb;
    head_sec.prb_count = head.desc.prb_count;
    head_sec.mask      = head.desc.mask;
    head_sec.qam_bits  = head.desc.qam_bits;
    head_sec.step      = head.desc.step;
    head_sec.recip     = head.desc.recip;
    head_sec.budget    = ctrl.stream_budget[head.desc.stream];
    head_sec.seq       = seq_q[head.desc.stream];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        seq_q[s] <= '0;
      end
    end else if (sec_start) begin
      seq_q[head.desc.stream] <= seq_q[head.desc.stream] + 1'b1;
    end
  end

  // ===========================================================================
  // Section state
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      phase_b_q   <= 1'b0;
      first_prb_q <= 1'b0;
      last_prb_q  <= 1'b0;
      prbs_left_q <= '0;
    end else begin
      state_q <= state_next;
      if (sec_start) begin
        phase_b_q   <= 1'b1;
        first_prb_q <= 1'b1;
        last_prb_q  <= head.count_one;
        prbs_left_q <= head.desc.prb_count;
      end else if (emit && !phase_b_q) begin
        phase_b_q <= 1'b1;
      end else if (emit) begin
        phase_b_q   <= 1'b0;
        first_prb_q <= 1'b0;
        last_prb_q  <= (prbs_left_q == PRB_W'(2));
        prbs_left_q <= prbs_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sec_start) begin
      sec_q <= head_sec;
    end
  end

  // ===========================================================================
  // Reserved beats
  // ===========================================================================

  logic                 emit_a;
  logic [RESERVE_W-1:0] reserve_add;

  assign emit_a      = emit & (sec_start | ~phase_b_q);
  assign reserve_add = !emit_a ? '0 : sec_start ? start_reserve : next_reserve;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + RESERVED_W'(reserve_add) - RESERVED_W'(credit_return);
    end
  end

  assign reserved_beats = reserved_q;

  // ===========================================================================
  // Beat output and error pulses
  // ===========================================================================

  logic         beat_valid_q;
  beat_t        beat_q;
  fhc_err_evt_t err_evt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      err_evt_q    <= '0;
    end else begin
      beat_valid_q <= emit;
      err_evt_q    <= evt;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      beat_q.sec       <= sec_start ? head_sec : sec_q;
      beat_q.sec_first <= sec_start | first_prb_q;
      beat_q.sec_last  <= sec_start ? head.count_one : last_prb_q;
      beat_q.beat_b    <= ~sec_start & phase_b_q;
      beat_q.comps     <= emit_zero ? '0 : fhc_comps_t'(iq_head.data);
    end
  end

  assign beat_valid = beat_valid_q;
  assign beat = beat_q;
  assign err_evt = err_evt_q;

  assign busy = desc_in_valid | ~queue_empty | iq_valid | (state_q != ST_IDLE)
              | (reserved_q != '0) | beat_valid_q;

  logic unused_inputs;
  assign unused_inputs = ^{ctrl.flush_timeout, queue_count, desc_in.reserved_hi,
                           desc_in.reserved_mid};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions' disable on reset reads to the linter as a synchronous use
  // verilator lint_off SYNCASYNCNET
  logic     expect_b_q;
  fhc_sec_t last_a_sec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_b_q   <= 1'b0;
      last_a_sec_q <= '0;
    end else if (beat_valid_q) begin
      expect_b_q <= ~beat_q.beat_b;
      if (!beat_q.beat_b) begin
        last_a_sec_q <= beat_q.sec;
      end
    end
  end

  a_b_follows_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_q |-> beat_q.beat_b == expect_b_q)
  else $error("beat order broken");

  a_b_same_section :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid_q && beat_q.beat_b |-> beat_q.sec == last_a_sec_q)
  else $error("beat B carries another section");

  a_reserved_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    ({1'b0, reserved_q} + (RESERVED_W + 1)'(reserve_add)) >= (RESERVED_W + 1)'(credit_return))
  else $error("credit returned beyond the reserved beats");

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) SUM_W'(reserved_q) <= EGRESS_DEPTH)
  else $error("reserved beats exceed the egress FIFO");

  a_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit_a |-> (level_sum + SUM_W'(reserve_add)) <= EGRESS_DEPTH)
  else $error("PRB admitted without room");

  a_one_pop_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_zero && join_pop))
  else $error("two descriptor pops in one cycle");

  a_fill_holds_input :
  assert property (@(posedge clk) disable iff (!rst_n) emit_zero |-> !iq_pop)
  else $error("input taken during zero fill");

  a_section_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == ST_SECTION || state_q == ST_FILL) |-> prbs_left_q != '0)
  else $error("open section without PRBs left");

  // From the first edge after reset the skid's ready is low exactly while its
  // spare entry is full, so a held head with ready low counts as two.
  logic              desc_spare;
  logic [HELD_W-1:0] desc_held;

  assign desc_spare = desc_in_valid & ~s_axis_desc_tready;
  assign desc_held  = HELD_W'(queue_count) + HELD_W'(desc_in_valid) + HELD_W'(desc_spare);

  a_desc_window :
  assert property (@(posedge clk) disable iff (!rst_n) desc_held <= HELD_W'(HELD_LIMIT))
  else $error("more descriptors held than the tag window allows");

`ifdef FHC_ASSUME_AXI_INPUTS
  a_iq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_iq_tvalid && !s_axis_iq_tready |=> s_axis_iq_tvalid
      && $stable(
      s_axis_iq_tdata
  ) && $stable(
      s_axis_iq_tuser
  ) && $stable(
      s_axis_iq_tlast
  ))
  else $error("sample master changed a held beat");

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_desc_tvalid && !s_axis_desc_tready |=> s_axis_desc_tvalid
      && $stable(
      s_axis_desc_tdata
  ))
  else $error("descriptor master changed a held descriptor");
`endif
`endif

endmodule
