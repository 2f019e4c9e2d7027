// =============================================================================
// fhc_bfw_result_props.sv : formal harness for the result slot credits
// =============================================================================

module fhc_bfw_result_props
  import fhc_bfw_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16,
    parameter int unsigned TAG_BITS   = 2
) (
    input logic clk,

    // Jobs offered by the PRB buffer
    input logic     job_load,
    input bfw_job_t job_next,

    // Beam table, MAC results and output port
    input logic                                                       beam_request,
    input logic [HALF_RES-1:0][FHC_BFW_CFG_SMALL.antennas*CPLX_W-1:0] result_data,
    input logic [HALF_RES-1:0]                                        result_sat,
    input logic                                                       m_axis_out_tready
);

  // ===========================================================================
  // Configuration
  // ===========================================================================

  localparam fhc_bfw_cfg_t CFG = '{
      antennas: FHC_BFW_CFG_SMALL.antennas,
      max_layers: MAX_LAYERS,
      beams: FHC_BFW_CFG_SMALL.beams,
      prb_limit: FHC_BFW_CFG_SMALL.prb_limit,
      desc_depth: FHC_BFW_CFG_SMALL.desc_depth,
      counter_w: FHC_BFW_CFG_SMALL.counter_w,
      enable_reset: FHC_BFW_CFG_SMALL.enable_reset
  };

  // verilog_format: off
  localparam int unsigned ROW_W     = CFG.antennas * CPLX_W;
  localparam int unsigned STAGES    = MAC_DEPTH - 1;
  localparam int unsigned CREDIT_W  = 3;
  localparam int unsigned BEAT_W    = 3;
  localparam int unsigned LAST_SLOT = RESULT_SLOTS - 1;
  // verilog_format: on

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_MAC,
    SLOT_HELD
  } slot_state_e;

  function automatic logic [RSLOT_W-1:0] next_slot(input logic [RSLOT_W-1:0] slot);
    return (32'(slot) == LAST_SLOT) ? '0 : slot + 1'b1;
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Job source
  // ===========================================================================

  // A job stays offered and unchanged until its release, and the next one
  // may follow in the cycle after, as from a full second buffer slot.
  logic     job_valid_q;
  bfw_job_t job_q;
  logic     job_release;
  logic     job_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_slot_q  <= 1'b0;
    end else begin
      if (job_release || !job_valid_q) begin
        job_valid_q <= job_load;
      end
      if (job_release) begin
        job_slot_q <= !job_slot_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_release || !job_valid_q) begin
      job_q <= job_next;
    end
  end

  // ===========================================================================
  // Sequencer and egress
  // ===========================================================================

  logic                       buf_rd_en;
  logic                       buf_rd_slot;
  logic      [   LAYER_W-1:0] buf_rd_layer;
  logic                       buf_rd_half;
  logic                       beam_rd_en;
  logic      [    BEAM_W-1:0] beam_rd_beam;
  logic                       beam_rd_count;
  logic                       beam_boundary;
  logic                       step_valid;
  bfw_step_t                  step;
  logic                       credit_return;
  logic                       sequencer_busy;

  logic                       result_valid;
  logic      [   RSLOT_W-1:0] result_rslot;
  bfw_meta_t                  result_meta;
  logic                       m_axis_out_tvalid;
  logic      [     ROW_W-1:0] m_axis_out_tdata;
  logic      [OUT_USER_W-1:0] m_axis_out_tuser;
  logic                       m_axis_out_tlast;
  bfw_evt_t                   egress_evt;
  logic                       egress_busy;

  fhc_bfw_sequencer #(
      .CFG   (CFG),
      .job_t (bfw_job_t),
      .step_t(bfw_step_t)
  ) u_sequencer (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid_q),
      .job          (job_q),
      .job_slot     (job_slot_q),
      .job_release  (job_release),
      .buf_rd_en    (buf_rd_en),
      .buf_rd_slot  (buf_rd_slot),
      .buf_rd_layer (buf_rd_layer),
      .buf_rd_half  (buf_rd_half),
      .beam_rd_en   (beam_rd_en),
      .beam_rd_beam (beam_rd_beam),
      .beam_rd_count(beam_rd_count),
      .beam_request (beam_request),
      .beam_boundary(beam_boundary),
      .step_valid   (step_valid),
      .step         (step),
      .credit_return(credit_return),
      .busy         (sequencer_busy)
  );

  fhc_bfw_egress #(
      .CFG   (CFG),
      .meta_t(bfw_meta_t)
  ) u_egress (
      .clk              (clk),
      .rst_n            (rst_n),
      .result_valid     (result_valid),
      .result_rslot     (result_rslot),
      .result_meta      (result_meta),
      .result_data      (result_data),
      .result_sat       (result_sat),
      .credit_return    (credit_return),
      .m_axis_out_tvalid(m_axis_out_tvalid),
      .m_axis_out_tready(m_axis_out_tready),
      .m_axis_out_tdata (m_axis_out_tdata),
      .m_axis_out_tuser (m_axis_out_tuser),
      .m_axis_out_tlast (m_axis_out_tlast),
      .evt              (egress_evt),
      .busy             (egress_busy)
  );

  // ===========================================================================
  // MAC array delay line
  // ===========================================================================

  // A last step issued in cycle t is seen here in t + 1 and lands in the
  // egress in t + MAC_DEPTH
  logic      [STAGES-1:0] line_valid_q;
  bfw_step_t [STAGES-1:0] line_step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q <= {line_valid_q[STAGES-2:0], step_valid && step.last};
    end
  end

  always_ff @(posedge clk) begin
    line_step_q[0] <= step;
    for (int stage = 1; stage < STAGES; stage++) begin
      line_step_q[stage] <= line_step_q[stage-1];
    end
  end

  assign result_valid = line_valid_q[STAGES-1];
  assign result_rslot = line_step_q[STAGES-1].rslot;
  assign result_meta  = line_step_q[STAGES-1].meta;

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Jobs are tagged with their load count in section_id
  logic [TAG_BITS-1:0] loaded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_q <= '0;
    end else if (job_load && (job_release || !job_valid_q)) begin
      loaded_q <= loaded_q + 1'b1;
    end
  end

  always_comb begin
    assume (job_next.layers != '0 && 32'(job_next.layers) <= MAX_LAYERS);
    assume (job_next.section_id[TAG_BITS-1:0] == loaded_q);
  end

  // ===========================================================================
  // Reference slots
  // ===========================================================================

  // Each reservation takes the next slot in round-robin order and is freed
  // by the credit of its sixth beat. A slot is reserved from its last step
  // (SLOT_MAC) and holds a result from its landing (SLOT_HELD).
  logic                                           take;
  logic                                           reserve;
  bfw_out_user_t                                  out_user;

  slot_state_e   [RESULT_SLOTS-1:0]               state_q;
  logic          [RESULT_SLOTS-1:0][TAG_BITS-1:0] tag_q;
  logic          [RESULT_SLOTS-1:0]               half_q;
  logic          [     RSLOT_W-1:0]               reserve_slot_q;
  logic          [     RSLOT_W-1:0]               land_slot_q;
  logic          [     RSLOT_W-1:0]               send_slot_q;
  logic          [      BEAT_W-1:0]               beat_q;
  logic          [    CREDIT_W-1:0]               reserved_q;
  logic          [    CREDIT_W-1:0]               returned_q;
  logic                                           last_issue_q;
  logic          [     RSLOT_W-1:0]               last_slot_q;
  logic                                           returned_last_q;

  assign take     = m_axis_out_tvalid && m_axis_out_tready;
  assign reserve  = buf_rd_en && LAYERS_W'(buf_rd_layer) + 1'b1 == job_q.layers;
  assign out_user = bfw_out_user_t'(m_axis_out_tuser);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= {RESULT_SLOTS{SLOT_FREE}};
      reserve_slot_q  <= '0;
      land_slot_q     <= '0;
      send_slot_q     <= '0;
      beat_q          <= '0;
      reserved_q      <= '0;
      returned_q      <= '0;
      last_issue_q    <= 1'b0;
      returned_last_q <= 1'b0;
    end else begin
      reserved_q      <= reserved_q + CREDIT_W'(reserve) - CREDIT_W'(credit_return);
      returned_q      <= returned_q + CREDIT_W'(credit_return);
      last_issue_q    <= reserve;
      returned_last_q <= credit_return;
      if (reserve) begin
        state_q[reserve_slot_q] <= SLOT_MAC;
        reserve_slot_q          <= next_slot(reserve_slot_q);
      end
      if (result_valid) begin
        state_q[land_slot_q] <= SLOT_HELD;
        land_slot_q          <= next_slot(land_slot_q);
      end
      if (take) begin
        if (32'(beat_q) == HALF_RES - 1) begin
          state_q[send_slot_q] <= SLOT_FREE;
          send_slot_q          <= next_slot(send_slot_q);
          beat_q               <= '0;
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reserve) begin
      tag_q[reserve_slot_q]  <= job_q.section_id[TAG_BITS-1:0];
      half_q[reserve_slot_q] <= buf_rd_half;
      last_slot_q            <= reserve_slot_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // At most RESULT_SLOTS reserved, never a return with none reserved
  a_credit_limit :
  assert property (@(posedge clk) !rst_n || !reserve || reserved_q < CREDIT_W'(RESULT_SLOTS));

  a_credit_owed :
  assert property (@(posedge clk) !rst_n || !credit_return || reserved_q != '0);

  a_credit_count :
  assert property (@(posedge clk) !rst_n || 32'(reserved_q) <= RESULT_SLOTS);

  // A slot is reserved only once its credit has come back
  a_reserve_free :
  assert property (@(posedge clk) !rst_n || !reserve || state_q[reserve_slot_q] == SLOT_FREE);

  a_step_rslot :
  assert property (@(posedge clk)
    !rst_n || !step_valid || !step.last || (last_issue_q && step.rslot == last_slot_q));

  // A result lands only on its own reserved and empty slot, in order
  a_land_reserved :
  assert property (@(posedge clk)
    !rst_n || !result_valid || (result_rslot == land_slot_q && state_q[land_slot_q] == SLOT_MAC));

  // Slots leave in the order reserved, six beats each
  a_send_held :
  assert property (@(posedge clk) !rst_n || !take || state_q[send_slot_q] == SLOT_HELD);

  a_send_order :
  assert property (@(posedge clk)
    !rst_n || !take || (out_user.section_id[TAG_BITS-1:0] == tag_q[send_slot_q]
    && 32'(out_user.re) == (half_q[send_slot_q] ? HALF_RES : 0) + 32'(beat_q)));

  // Each credit returns exactly once, with the sixth beat of its slot
  a_credit_once :
  assert property (@(posedge clk) !rst_n || credit_return == (take && 32'(beat_q) == HALF_RES - 1));

  // Every reservation is either in a slot or in flight to one
  a_credit_conserved :
  assert property (@(posedge clk)
    !rst_n || 32'(reserved_q) == 32'(state_q[0] != SLOT_FREE) + 32'(state_q[1] != SLOT_FREE)
                                 + 32'(state_q[2] != SLOT_FREE));

  // ===========================================================================
  // Induction lemmas
  // ===========================================================================

  // From the oldest sent slot, the slots hold results, then wait on the MAC
  // array, then are free.
  logic [1:0] held_count;
  logic [1:0] mac_count;
  logic       ring_ok;

  always_comb begin
    logic [RSLOT_W-1:0] slot;
    held_count = '0;
    mac_count  = '0;
    for (int i = 0; i < RESULT_SLOTS; i++) begin
      held_count = held_count + 2'(state_q[i] == SLOT_HELD);
      mac_count  = mac_count + 2'(state_q[i] == SLOT_MAC);
    end
    ring_ok = 32'(send_slot_q) < RESULT_SLOTS && 32'(land_slot_q) < RESULT_SLOTS
              && 32'(reserve_slot_q) < RESULT_SLOTS && 32'(beat_q) < HALF_RES;
    slot = send_slot_q;
    for (int k = 0; k < RESULT_SLOTS; k++) begin
      if (k < 32'(held_count)) begin
        ring_ok = ring_ok && state_q[slot] == SLOT_HELD;
      end else if (k < 32'(held_count) + 32'(mac_count)) begin
        ring_ok = ring_ok && state_q[slot] == SLOT_MAC;
      end else begin
        ring_ok = ring_ok && state_q[slot] == SLOT_FREE;
      end
      if (k + 1 == 32'(held_count)) begin
        ring_ok = ring_ok && land_slot_q == next_slot(slot);
      end
      if (k + 1 == 32'(held_count) + 32'(mac_count)) begin
        ring_ok = ring_ok && reserve_slot_q == next_slot(slot);
      end
      slot = next_slot(slot);
    end
    if (held_count == '0) begin
      ring_ok = ring_ok && land_slot_q == send_slot_q;
    end
    if (held_count == '0 && mac_count == '0) begin
      ring_ok = ring_ok && reserve_slot_q == send_slot_q;
    end
  end

  // Results in the delay line and the step register, oldest first, carry
  // the slots and tags of the reservations still waiting on the MAC array
  logic line_ok;
  logic [2:0] line_count;

  always_comb begin
    logic [RSLOT_W-1:0] slot;
    line_ok    = 1'b1;
    line_count = '0;
    slot       = land_slot_q;
    for (int stage = STAGES - 1; stage >= 0; stage--) begin
      if (line_valid_q[stage]) begin
        line_ok = line_ok && line_step_q[stage].rslot == slot
                  && line_step_q[stage].meta.section_id[TAG_BITS-1:0] == tag_q[slot]
                  && line_step_q[stage].meta.half == half_q[slot];
        line_count = line_count + 1'b1;
        slot = next_slot(slot);
      end
    end
    if (last_issue_q) begin
      line_ok = line_ok && step_valid && step.last && step.rslot == slot
                && step.meta.section_id[TAG_BITS-1:0] == tag_q[slot] && step.meta.half == half_q[slot];
    end
  end

  // Egress slots and send position against the beats taken
  logic                    egress_ok;
  logic      [RSLOT_W-1:0] egress_slot;
  logic      [RSLOT_W-1:0] after_slot;
  logic      [ BEAT_W-1:0] after_beat;
  bfw_meta_t               egress_meta [RESULT_SLOTS];

  assign egress_slot = RSLOT_W'(u_egress.send_slot);
  assign after_slot  = (32'(beat_q) == HALF_RES - 1) ? next_slot(send_slot_q) : send_slot_q;
  assign after_beat  = (32'(beat_q) == HALF_RES - 1) ? '0 : beat_q + 1'b1;

  always_comb begin
    for (int i = 0; i < RESULT_SLOTS; i++) begin
      egress_meta[i] = u_egress.slot_meta[i];
    end
    egress_ok = 1'b1;
    for (int i = 0; i < RESULT_SLOTS; i++) begin
      egress_ok = egress_ok && u_egress.slot_full[i] == (state_q[i] == SLOT_HELD
                  && !(m_axis_out_tvalid && 32'(send_slot_q) == i && 32'(beat_q) == HALF_RES - 1));
      if (u_egress.slot_full[i]) begin
        egress_ok = egress_ok && egress_meta[i].section_id[TAG_BITS-1:0] == tag_q[i]
                    && egress_meta[i].half == half_q[i];
      end
    end
    if (m_axis_out_tvalid) begin
      egress_ok = egress_ok && state_q[send_slot_q] == SLOT_HELD && egress_slot == after_slot
                  && BEAT_W'(u_egress.send_beat) == after_beat
                  && u_egress.out_slot_end == (32'(beat_q) == HALF_RES - 1)
                  && out_user.section_id[TAG_BITS-1:0] == tag_q[send_slot_q]
                  && 32'(out_user.re) == (half_q[send_slot_q] ? HALF_RES : 0) + 32'(beat_q);
    end else begin
      egress_ok = egress_ok && egress_slot == send_slot_q && BEAT_W'(u_egress.send_beat) == beat_q
                  && (beat_q == '0 || state_q[send_slot_q] == SLOT_HELD);
    end
  end

  l_ring :
  assert property (@(posedge clk) !rst_n || ring_ok);

  l_sequencer :
  assert property (@(posedge clk)
    !rst_n || (32'(u_sequencer.credits_q) + 32'(reserved_q) == RESULT_SLOTS
    && u_sequencer.rslot_q == reserve_slot_q
    && (step_valid && step.last) == last_issue_q));

  // The sequencer's place in the job it holds
  l_position :
  assert property (@(posedge clk)
    !rst_n || (!job_valid_q || (job_q.layers != '0 && 32'(job_q.layers) <= MAX_LAYERS))
    && (u_sequencer.active_q ? job_valid_q
    && LAYERS_W'(u_sequencer.layer_q) < job_q.layers
    && u_sequencer.last_q == (LAYERS_W'(u_sequencer.layer_q) + 1'b1 == job_q.layers)
    : u_sequencer.layer_q == '0 && !u_sequencer.pass_q));

  l_line :
  assert property (@(posedge clk)
    !rst_n || (line_ok && mac_count == 2'(line_count) + 2'(last_issue_q)));

  l_egress :
  assert property (@(posedge clk) !rst_n || egress_ok);

  // ===========================================================================
  // Covers
  // ===========================================================================

  c_all_credits :
  cover property (@(posedge clk) rst_n && reserved_q == CREDIT_W'(RESULT_SLOTS) && take);

  c_credit_wait :
  cover property (@(posedge clk)
    rst_n && reserved_q == CREDIT_W'(RESULT_SLOTS) && u_sequencer.active_q && !buf_rd_en);

  c_slot_reused :
  cover property (@(posedge clk) rst_n && returned_q == CREDIT_W'(4) && result_valid);

  c_reserve_after_return :
  cover property (@(posedge clk) rst_n && reserve && returned_last_q && reserved_q == CREDIT_W'(2));

endmodule
