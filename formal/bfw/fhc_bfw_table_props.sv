// =============================================================================
// fhc_bfw_table_props.sv : formal harness for beam table writes at boundaries
// =============================================================================

module fhc_bfw_table_props
  import fhc_bfw_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16,
    parameter int unsigned BEAMS      = 256
) (
    input logic clk,

    // Jobs offered by the PRB buffer
    input logic     job_load,
    input bfw_job_t job_next,

    // Beam weights and register pulses
    input logic                          s_axis_bfw_tvalid,
    input logic      [WEIGHT_DATA_W-1:0] s_axis_bfw_tdata,
    input logic      [WEIGHT_USER_W-1:0] s_axis_bfw_tuser,
    input logic                          s_axis_bfw_tlast,
    input bfw_ctrl_t                     ctrl,

    // Result slot credits
    input logic credit_return
);

  // ===========================================================================
  // Configuration
  // ===========================================================================

  localparam fhc_bfw_cfg_t CFG = '{
      antennas: FHC_BFW_CFG_SMALL.antennas,
      max_layers: MAX_LAYERS,
      beams: BEAMS,
      prb_limit: FHC_BFW_CFG_SMALL.prb_limit,
      desc_depth: FHC_BFW_CFG_SMALL.desc_depth,
      counter_w: FHC_BFW_CFG_SMALL.counter_w,
      enable_reset: FHC_BFW_CFG_SMALL.enable_reset
  };

  localparam int unsigned ROW_W = CFG.antennas * CPLX_W;
  localparam int unsigned CREDIT_W = 3;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
    end else if (job_release || !job_valid_q) begin
      job_valid_q <= job_load;
    end
  end

  always_ff @(posedge clk) begin
    if (job_release || !job_valid_q) begin
      job_q <= job_next;
    end
  end

  // ===========================================================================
  // Sequencer and beam table
  // ===========================================================================

  logic                    buf_rd_en;
  logic                    buf_rd_slot;
  logic      [LAYER_W-1:0] buf_rd_layer;
  logic                    buf_rd_half;
  logic                    beam_rd_en;
  logic      [ BEAM_W-1:0] beam_rd_beam;
  logic                    beam_rd_count;
  logic      [  ROW_W-1:0] beam_rd_row;
  logic                    beam_rd_loaded;
  logic                    beam_request;
  logic                    beam_boundary;
  logic                    step_valid;
  bfw_step_t               step;
  logic                    sequencer_busy;
  logic                    s_axis_bfw_tready;
  bfw_evt_t                table_evt;
  logic                    table_busy;

  fhc_bfw_sequencer #(
      .CFG   (CFG),
      .job_t (bfw_job_t),
      .step_t(bfw_step_t)
  ) u_sequencer (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid_q),
      .job          (job_q),
      .job_slot     (1'b0),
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

  fhc_bfw_beam_table #(
      .CFG(CFG)
  ) u_beam_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_bfw_tvalid(s_axis_bfw_tvalid),
      .s_axis_bfw_tready(s_axis_bfw_tready),
      .s_axis_bfw_tdata (s_axis_bfw_tdata),
      .s_axis_bfw_tuser (s_axis_bfw_tuser),
      .s_axis_bfw_tlast (s_axis_bfw_tlast),
      .ctrl             (ctrl),
      .rd_en            (beam_rd_en),
      .rd_beam          (beam_rd_beam),
      .rd_count         (beam_rd_count),
      .rd_row           (beam_rd_row),
      .rd_loaded        (beam_rd_loaded),
      .request          (beam_request),
      .boundary         (beam_boundary),
      .evt              (table_evt),
      .busy             (table_busy)
  );

  // Table state as the RAM port and the valid flops see it
  logic                  ram_write;
  logic [BEAM_DEPTH-1:0] valid_bits;

  assign ram_write  = u_beam_table.u_ram.en && u_beam_table.u_ram.we;
  assign valid_bits = u_beam_table.valid_q;

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Credits come back only for last steps already issued
  logic [CREDIT_W-1:0] reserved_q;
  logic                reserve;

  assign reserve = buf_rd_en && LAYERS_W'(buf_rd_layer) + 1'b1 == job_q.layers;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + CREDIT_W'(reserve) - CREDIT_W'(credit_return);
    end
  end

  always_comb begin
    assume (job_next.layers != '0 && 32'(job_next.layers) <= MAX_LAYERS);
    assume (!credit_return || reserved_q != '0);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A PRB is in progress from the cycle of its first step to its release,
  // both included
  logic                  in_job_q;
  logic                  in_job;
  logic                  in_job_last_q;
  logic [BEAM_DEPTH-1:0] valid_last_q;

  assign in_job = in_job_q || buf_rd_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_job_q      <= 1'b0;
      in_job_last_q <= 1'b0;
    end else begin
      in_job_q      <= in_job && !job_release;
      in_job_last_q <= in_job;
    end
    valid_last_q <= valid_bits;
  end

  a_no_write_in_job :
  assert property (@(posedge clk) !rst_n || !in_job || !ram_write);

  a_valid_held_in_job :
  assert property (@(posedge clk) !rst_n || !in_job_last_q || valid_bits == valid_last_q);

  a_release_in_job :
  assert property (@(posedge clk) !rst_n || !job_release || in_job);

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic released_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_last_q <= 1'b0;
    end else begin
      released_last_q <= job_release;
    end
  end

  c_write_between_jobs :
  cover property (@(posedge clk) rst_n && ram_write && released_last_q && job_valid_q);

  c_clear_between_jobs :
  cover property (@(posedge clk)
    rst_n && beam_boundary && ctrl.clear_beams && job_valid_q && valid_bits != '0);

  c_start_over_request :
  cover property (@(posedge clk) rst_n && buf_rd_en && !in_job_q && beam_request);

  c_credit_stall :
  cover property (@(posedge clk) rst_n && in_job_q && !buf_rd_en && beam_request);

endmodule
