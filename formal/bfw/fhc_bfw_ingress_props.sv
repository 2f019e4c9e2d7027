// =============================================================================
// fhc_bfw_ingress_props.sv : formal harness for the ingress fill rules
// =============================================================================

module fhc_bfw_ingress_props
  import fhc_bfw_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input logic clk,

    // Descriptors and samples
    input logic                          s_axis_desc_tvalid,
    input logic      [  DESC_DATA_W-1:0] s_axis_desc_tdata,
    input logic                          s_axis_iq_tvalid,
    input logic      [SAMPLE_DATA_W-1:0] s_axis_iq_tdata,
    input logic      [SAMPLE_USER_W-1:0] s_axis_iq_tuser,
    input logic                          s_axis_iq_tlast,
    input bfw_ctrl_t                     ctrl,

    // Read side
    input logic               rd_en,
    input logic [LAYER_W-1:0] rd_layer,
    input logic               rd_half,
    input logic               job_release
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

  localparam int unsigned BEAT_W = LAYER_W + 1;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Ingress and PRB buffer
  // ===========================================================================

  logic                         s_axis_desc_tready;
  logic                         s_axis_iq_tready;
  logic                         fill_ready;
  logic                         fill_write;
  logic     [      LAYER_W-1:0] fill_layer;
  logic                         fill_half;
  logic     [SAMPLE_DATA_W-1:0] fill_data;
  logic                         fill_done;
  bfw_job_t                     fill_job;
  bfw_evt_t                     ingress_evt;
  logic                         ingress_busy;

  logic                         job_valid;
  bfw_job_t                     job;
  logic                         job_slot;
  logic     [SAMPLE_DATA_W-1:0] rd_data;
  logic                         buffer_busy;

  fhc_bfw_ingress #(
      .CFG   (CFG),
      .desc_t(bfw_desc_t),
      .job_t (bfw_job_t)
  ) u_ingress (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_desc_tvalid(s_axis_desc_tvalid),
      .s_axis_desc_tready(s_axis_desc_tready),
      .s_axis_desc_tdata (s_axis_desc_tdata),
      .s_axis_iq_tvalid  (s_axis_iq_tvalid),
      .s_axis_iq_tready  (s_axis_iq_tready),
      .s_axis_iq_tdata   (s_axis_iq_tdata),
      .s_axis_iq_tuser   (s_axis_iq_tuser),
      .s_axis_iq_tlast   (s_axis_iq_tlast),
      .ctrl              (ctrl),
      .fill_ready        (fill_ready),
      .fill_write        (fill_write),
      .fill_layer        (fill_layer),
      .fill_half         (fill_half),
      .fill_data         (fill_data),
      .fill_done         (fill_done),
      .fill_job          (fill_job),
      .evt               (ingress_evt),
      .busy              (ingress_busy)
  );

  fhc_bfw_prb_buffer #(
      .CFG  (CFG),
      .job_t(bfw_job_t)
  ) u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_ready (fill_ready),
      .fill_write (fill_write),
      .fill_layer (fill_layer),
      .fill_half  (fill_half),
      .fill_data  (fill_data),
      .fill_done  (fill_done),
      .fill_job   (fill_job),
      .job_valid  (job_valid),
      .job        (job),
      .job_slot   (job_slot),
      .job_release(job_release),
      .rd_en      (rd_en),
      .rd_slot    (job_slot),
      .rd_layer   (rd_layer),
      .rd_half    (rd_half),
      .rd_data    (rd_data),
      .busy       (buffer_busy)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The sequencer reads and releases only the current job, within its layers
  always_comb begin
    if (rst_n) begin
      assume (job_valid || !(rd_en || job_release));
      assume (!rd_en || LAYERS_W'(rd_layer) < job.layers);
    end else begin
      assume (!rd_en && !job_release);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The fill rules that the buffer harness assumes of the ingress
  logic [BEAT_W-1:0] beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (fill_done) begin
      beat_q <= '0;
    end else if (fill_write) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  a_fill_ready :
  assert property (@(posedge clk) !rst_n || fill_ready || !(fill_write || fill_done));

  a_done_with_write :
  assert property (@(posedge clk) !rst_n || !fill_done || fill_write);

  a_beat_order :
  assert property (@(posedge clk) !rst_n || !fill_write || {fill_layer, fill_half} == beat_q);

  a_beat_range :
  assert property (@(posedge clk) !rst_n || !fill_write || 32'(beat_q) < 2 * MAX_LAYERS);

  a_done_last :
  assert property (@(posedge clk)
    !rst_n || !fill_done || (fill_half && LAYERS_W'(fill_layer) + 1'b1 == fill_job.layers));

  a_done_layers :
  assert property (@(posedge clk)
    !rst_n || !fill_done || (fill_job.layers != '0 && 32'(fill_job.layers) <= MAX_LAYERS));

  a_queue_bound :
  assert property (@(posedge clk) !rst_n || 32'(u_ingress.queue_count) <= DESC_DEPTH_MAX);

  // ===========================================================================
  // Covers
  // ===========================================================================

  c_both_full :
  cover property (@(posedge clk) rst_n && u_buffer.full_q == '1 && !fill_ready);

  c_fill_after_release :
  cover property (@(posedge clk) rst_n && fill_done && job_release);

  c_zero_fill :
  cover property (@(posedge clk) rst_n && fill_done && u_ingress.write_zero);

endmodule
