// =============================================================================
// fhc_bfw_ingress.sv : descriptor queue, section framing and PRB jobs
// =============================================================================

module fhc_bfw_ingress
  import fhc_bfw_pkg::*;
#(
    parameter fhc_bfw_cfg_t CFG    = FHC_BFW_CFG_DEFAULT,
    parameter type          desc_t = bfw_desc_t,
    parameter type          job_t  = bfw_job_t
) (
    input logic clk,
    input logic rst_n,

    // Section descriptors
    input  logic                   s_axis_desc_tvalid,
    output logic                   s_axis_desc_tready,
    input  logic [DESC_DATA_W-1:0] s_axis_desc_tdata,

    // Layer samples
    input  logic                     s_axis_iq_tvalid,
    output logic                     s_axis_iq_tready,
    input  logic [SAMPLE_DATA_W-1:0] s_axis_iq_tdata,
    input  logic [SAMPLE_USER_W-1:0] s_axis_iq_tuser,
    input  logic                     s_axis_iq_tlast,

    // Registers, of which only the enable is read here
    // verilator lint_off UNUSEDSIGNAL
    input bfw_ctrl_t ctrl,
    // verilator lint_on UNUSEDSIGNAL

    // PRB buffer fill side
    input  logic                     fill_ready,
    output logic                     fill_write,
    output logic [      LAYER_W-1:0] fill_layer,
    output logic                     fill_half,
    output logic [SAMPLE_DATA_W-1:0] fill_data,
    output logic                     fill_done,
    output job_t                     fill_job,

    output bfw_evt_t evt,
    output logic     busy
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned LIMIT_W       = PRB_W + 1;
  localparam int unsigned BEAM_COUNT_W  = BEAM_W + 1;
  localparam int unsigned QUEUE_COUNT_W = $clog2(CFG.desc_depth + 1);

  localparam logic [LIMIT_W-1:0]      PRB_LIMIT  = LIMIT_W'(CFG.prb_limit);
  localparam logic [LAYERS_W-1:0]     MAX_LAYERS = LAYERS_W'(CFG.max_layers);
  localparam logic [BEAM_COUNT_W-1:0] BEAM_COUNT = BEAM_COUNT_W'(CFG.beams);
  // verilog_format: on

  typedef struct packed {
    logic                     last;
    logic [SAMPLE_USER_W-1:0] user;
    logic [SAMPLE_DATA_W-1:0] data;
  } iq_beat_t;

  // Checks are made on the way into the queue, so the head needs none
  typedef struct packed {
    logic [DESC_BEAMS-1:0][BEAM_W-1:0] beams;
    logic [SECTION_ID_W-1:0]           section_id;
    logic [TAG_W-1:0]                  tag;
    logic [PRB_W-1:0]                  start_prb;
    logic [PRB_W-1:0]                  prb_count;
    logic [LAYERS_W-1:0]               layers;
    logic [SHIFT_W-1:0]                shift;
    logic                              zero;
    logic                              invalid;
    logic                              one_layer;
    logic                              one_prb;
  } queued_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DISCARD,
    ST_SECTION,
    ST_FILL
  } state_e;

  // ===========================================================================
  // Descriptor checks
  // ===========================================================================

  desc_t                    desc_in;
  queued_t                  desc_checked;
  logic    [   LIMIT_W-1:0] range_end;
  logic    [DESC_BEAMS-1:0] beam_bad;
  logic                     desc_invalid;

  assign desc_in   = desc_t'(s_axis_desc_tdata);
  assign range_end = LIMIT_W'(desc_in.start_prb) + LIMIT_W'(desc_in.prb_count);

  for (genvar l = 0; l < DESC_BEAMS; l++) begin : g_beam_check
    assign beam_bad[l] = (LAYERS_W'(l) < desc_in.layers)
                       && (BEAM_COUNT_W'(desc_in.beams[l]) >= BEAM_COUNT);
  end

  assign desc_invalid = (desc_in.layers > MAX_LAYERS) || (range_end > PRB_LIMIT)
                      || (beam_bad != '0);

  always_comb begin
    desc_checked.beams = desc_in.beams;
    desc_checked.section_id = desc_in.section_id;
    desc_checked.tag = desc_in.tag;
    desc_checked.start_prb = desc_in.start_prb;
    desc_checked.prb_count = desc_in.prb_count;
    desc_checked.layers = desc_in.layers;
    desc_checked.shift = desc_in.shift;
    desc_checked.zero = (desc_in.layers == '0) || (desc_in.prb_count == '0);
    desc_checked.invalid = desc_invalid;
    desc_checked.one_layer = (desc_in.layers == LAYERS_W'(1));
    desc_checked.one_prb = (desc_in.prb_count == PRB_W'(1));
  end

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================

  queued_t                     head;
  logic                        queue_full;
  logic                        queue_empty;
  logic    [QUEUE_COUNT_W-1:0] queue_count;
  logic                        desc_push;
  logic                        desc_pop;
  logic                        running_q;

  // TREADY stays low through reset although ENABLE resets high
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign s_axis_desc_tready = running_q & ctrl.enable & ~queue_full;
  assign desc_push          = s_axis_desc_tvalid & s_axis_desc_tready;

  fhc_fifo #(
      .data_t(queued_t),
      .DEPTH (CFG.desc_depth)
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
  // Sample skid buffer
  // ===========================================================================

  iq_beat_t iq_in;
  iq_beat_t iq_head;
  logic     iq_valid;
  logic     iq_pop;
  logic     iq_held_q;
  logic     skid_valid;
  logic     skid_ready;

  // TREADY is held low in the cycle after the head beat waits, so every
  // cycle that delays a sample event shows at the port. The sticky-bit
  // bound counts only the cycles with TREADY high.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_held_q <= 1'b0;
    end else begin
      iq_held_q <= iq_valid & ~iq_pop;
    end
  end

  assign s_axis_iq_tready = skid_ready & ~iq_held_q;
  assign skid_valid       = s_axis_iq_tvalid & ~iq_held_q;
  assign iq_in            = '{last: s_axis_iq_tlast, user: s_axis_iq_tuser, data: s_axis_iq_tdata};

  fhc_skid #(
      .data_t(iq_beat_t)
  ) u_iq_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_valid),
      .in_ready (skid_ready),
      .in_data  (iq_in),
      .out_valid(iq_valid),
      .out_ready(iq_pop),
      .out_data (iq_head)
  );

  // ===========================================================================
  // Pairing decode
  // ===========================================================================

  logic             head_drop;
  logic             head_ready;
  logic             beat_marked;
  logic [TAG_W-1:0] tag_diff;
  logic             tag_paired;
  logic             tag_orphan_desc;

  assign head_drop       = ~queue_empty & head.zero;
  assign head_ready      = ~queue_empty & ~head.zero;
  assign beat_marked     = iq_head.user[MARK_BIT];
  assign tag_diff        = iq_head.user[TAG_LSB+:TAG_W] - head.tag;
  assign tag_paired      = (tag_diff == '0);
  assign tag_orphan_desc = ~tag_diff[TAG_W-1] & ~tag_paired;

  // ===========================================================================
  // Framing control
  // ===========================================================================

  state_e                 state_q;
  state_e                 state_next;
  logic                   half_q;
  logic                   layer_last_q;
  logic                   section_last_q;
  logic     [LAYER_W-1:0] layer_q;

  logic                   prb_last_beat;
  logic                   section_end;
  logic                   join_pop;
  logic                   start;
  logic                   write;
  logic                   write_zero;
  bfw_evt_t               evt_next;

  assign prb_last_beat = half_q & layer_last_q;
  assign section_end   = prb_last_beat & section_last_q;

  always_comb begin
    state_next       = state_q;
    iq_pop           = 1'b0;
    join_pop         = 1'b0;
    start            = 1'b0;
    write            = 1'b0;
    write_zero       = 1'b0;
    evt_next         = '0;

    // Layers or count zero leave the head on their own, before any pairing
    evt_next.dropped = head_drop;

    unique case (state_q)
      ST_IDLE, ST_DISCARD: begin
        if (iq_valid && !beat_marked) begin
          iq_pop = 1'b1;
          if (state_q == ST_IDLE) begin
            evt_next.unmarked = 1'b1;
          end else if (iq_head.last) begin
            state_next = ST_IDLE;
          end
        end else if (iq_valid && ctrl.enable && head_ready) begin
          if (tag_paired && head.invalid) begin
            join_pop         = 1'b1;
            iq_pop           = 1'b1;
            evt_next.invalid = 1'b1;
            state_next       = iq_head.last ? ST_IDLE : ST_DISCARD;
          end else if (tag_paired) begin
            if (fill_ready) begin
              join_pop               = 1'b1;
              iq_pop                 = 1'b1;
              start                  = 1'b1;
              write                  = 1'b1;
              evt_next.short_section = iq_head.last;
              state_next             = iq_head.last ? ST_FILL : ST_SECTION;
            end
          end else if (tag_orphan_desc) begin
            join_pop             = 1'b1;
            evt_next.orphan_desc = 1'b1;
          end else begin
            iq_pop                  = 1'b1;
            evt_next.orphan_section = 1'b1;
            state_next              = iq_head.last ? ST_IDLE : ST_DISCARD;
          end
        end
      end

      // A marked beat closes the section with a zero beat in its own place
      // and stays in the skid buffer for the next pairing.
      ST_SECTION: begin
        if (iq_valid && fill_ready) begin
          write = 1'b1;
          if (beat_marked) begin
            write_zero             = 1'b1;
            evt_next.short_section = 1'b1;
            state_next             = section_end ? ST_IDLE : ST_FILL;
          end else begin
            iq_pop = 1'b1;
            if (section_end) begin
              evt_next.long_section = ~iq_head.last;
              state_next            = iq_head.last ? ST_IDLE : ST_DISCARD;
            end else if (iq_head.last) begin
              evt_next.short_section = 1'b1;
              state_next             = ST_FILL;
            end
          end
        end
      end

      ST_FILL: begin
        if (fill_ready) begin
          write      = 1'b1;
          write_zero = 1'b1;
          if (section_end) begin
            state_next = ST_IDLE;
          end
        end
      end

      default: state_next = ST_IDLE;
    endcase
  end

  assign desc_pop = head_drop | join_pop;

  // ===========================================================================
  // Section position
  // ===========================================================================

  logic [   PRB_W-1:0] prbs_left_q;
  logic [   PRB_W-1:0] prb_q;
  logic [LAYERS_W-1:0] layers_q;
  logic                one_layer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      half_q         <= 1'b0;
      layer_q        <= '0;
      layer_last_q   <= 1'b0;
      section_last_q <= 1'b0;
      prbs_left_q    <= '0;
      prb_q          <= '0;
      layers_q       <= '0;
      one_layer_q    <= 1'b0;
    end else begin
      state_q <= state_next;

      // Beat 0 is written in the start cycle
      if (start) begin
        half_q         <= 1'b1;
        layer_q        <= '0;
        layer_last_q   <= head.one_layer;
        section_last_q <= head.one_prb;
        prbs_left_q    <= head.prb_count;
        prb_q          <= head.start_prb;
        layers_q       <= head.layers;
        one_layer_q    <= head.one_layer;
      end else if (write) begin
        half_q <= ~half_q;
        if (prb_last_beat) begin
          layer_q        <= '0;
          layer_last_q   <= one_layer_q;
          section_last_q <= (prbs_left_q == PRB_W'(2));
          prbs_left_q    <= prbs_left_q - 1'b1;
          prb_q          <= prb_q + 1'b1;
        end else if (half_q) begin
          layer_q      <= layer_q + 1'b1;
          layer_last_q <= (LAYERS_W'(layer_q) + LAYERS_W'(2) == layers_q);
        end
      end
    end
  end

  // ===========================================================================
  // Section context
  // ===========================================================================

  logic [SECTION_ID_W-1:0]             section_id_q;
  logic [     SHIFT_W-1:0]             shift_q;
  logic [  DESC_BEAMS-1:0][BEAM_W-1:0] beams_q;

  always_ff @(posedge clk) begin
    if (start) begin
      section_id_q <= head.section_id;
      shift_q      <= head.shift;
      beams_q      <= head.beams;
    end
  end

  // ===========================================================================
  // Buffer writes and jobs
  // ===========================================================================

  // A PRB is at least two beats, so its job never comes from the start cycle
  always_comb begin
    fill_job              = '0;
    fill_job.section_id   = section_id_q;
    fill_job.prb          = prb_q;
    fill_job.section_last = section_last_q;
    fill_job.shift        = shift_q;
    fill_job.layers       = layers_q;
    fill_job.beams        = beams_q;
  end

  assign fill_write = write;
  assign fill_layer = layer_q;
  assign fill_half  = half_q;
  assign fill_data  = write_zero ? '0 : iq_head.data;
  assign fill_done  = write & prb_last_beat;

  // ===========================================================================
  // Events and busy
  // ===========================================================================

  bfw_evt_t evt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_next;
    end
  end

  assign evt  = evt_q;
  assign busy = ~queue_empty | iq_valid | (state_q != ST_IDLE);

  logic unused_inputs;
  assign unused_inputs = ^{desc_in.reserved, queue_count};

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

  a_fill_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (fill_write || fill_done) |-> fill_ready)
  else $error("PRB buffer written while its fill slot is busy");

  a_done_with_write :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) fill_done |-> fill_write)
  else $error("PRB completed without its last beat");

  a_done_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    fill_done |-> fill_half && (LAYERS_W'(fill_layer) + 1'b1 == fill_job.layers))
  else $error("PRB completed at a beat other than its last");

  a_job_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    fill_done |-> LIMIT_W'(fill_job.prb) < PRB_LIMIT)
  else $error("PRB job beyond the PRB limit");

  a_job_layers :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    fill_done |-> fill_job.layers != '0 && fill_job.layers <= MAX_LAYERS)
  else $error("PRB job with a layer count out of range");

  a_one_desc_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(head_drop && join_pop))
  else $error("two descriptor pops in one cycle");

  a_fill_holds_input :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) write_zero |-> !iq_pop)
  else $error("sample taken during zero fill");

  a_held_beat_shown :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    iq_valid && !iq_pop |=> !s_axis_iq_tready)
  else $error("sample TREADY high after the head beat waited");

  a_pop_needs_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) iq_pop |-> iq_valid)
  else $error("sample popped from an empty skid buffer");

  a_start_paired :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    start |-> ctrl.enable && beat_marked && tag_paired && head_ready && !head.invalid)
  else $error("section started without a valid paired descriptor");

  a_open_has_prbs :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (state_q == ST_SECTION || state_q == ST_FILL) |-> prbs_left_q != '0)
  else $error("open section without PRBs left");

  a_open_layer_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (state_q == ST_SECTION || state_q == ST_FILL) |-> LAYERS_W'(layer_q) < layers_q)
  else $error("layer index beyond the section's layer count");

  a_closed_at_origin :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (state_q == ST_IDLE || state_q == ST_DISCARD) |-> layer_q == '0 && !half_q)
  else $error("section closed in the middle of a PRB");

  a_desc_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    desc_push |-> ctrl.enable && !queue_full)
  else $error("descriptor accepted without room or while disabled");

  a_queue_in_tag_window :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    32'(queue_count) <= DESC_DEPTH_MAX)
  else $error("more descriptors queued than the tags can pair after a reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !$isunknown(
      {fill_write, fill_done, s_axis_iq_tready, s_axis_desc_tready, evt, busy}
  ))
  else $error("ingress control output unknown");

`ifdef FHC_ASSUME_AXI_INPUTS
  a_iq_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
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
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    s_axis_desc_tvalid && !s_axis_desc_tready |=> s_axis_desc_tvalid && $stable(
      s_axis_desc_tdata
  ))
  else $error("descriptor master changed a held descriptor");
`endif
`endif

endmodule
