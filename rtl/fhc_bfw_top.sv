// =============================================================================
// fhc_bfw_top.sv : beamforming weight applicator top level
// =============================================================================

module fhc_bfw_top
  import fhc_bfw_pkg::*;
#(
    parameter fhc_bfw_cfg_t CFG    = FHC_BFW_CFG_DEFAULT,
    parameter type          desc_t = bfw_desc_t,
    parameter type          job_t  = bfw_job_t,
    parameter type          meta_t = bfw_meta_t,
    parameter type          step_t = bfw_step_t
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

    // Beam weights
    input  logic                     s_axis_bfw_tvalid,
    output logic                     s_axis_bfw_tready,
    input  logic [WEIGHT_DATA_W-1:0] s_axis_bfw_tdata,
    input  logic [WEIGHT_USER_W-1:0] s_axis_bfw_tuser,
    input  logic                     s_axis_bfw_tlast,

    // Antenna samples
    output logic                           m_axis_out_tvalid,
    input  logic                           m_axis_out_tready,
    output logic [CFG.antennas*CPLX_W-1:0] m_axis_out_tdata,
    output logic [         OUT_USER_W-1:0] m_axis_out_tuser,
    output logic                           m_axis_out_tlast,

    // Configuration and status
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    output logic irq
);

  localparam int unsigned ROW_W = CFG.antennas * CPLX_W;

  // ===========================================================================
  // Inter-unit nets
  // ===========================================================================

  bfw_ctrl_t                                ctrl;
  bfw_evt_t                                 ingress_evt;
  bfw_evt_t                                 table_evt;
  bfw_evt_t                                 egress_evt;
  bfw_evt_t                                 evt;

  logic                                     fill_ready;
  logic                                     fill_write;
  logic      [      LAYER_W-1:0]            fill_layer;
  logic                                     fill_half;
  logic      [SAMPLE_DATA_W-1:0]            fill_data;
  logic                                     fill_done;
  job_t                                     fill_job;

  logic                                     job_valid;
  job_t                                     job;
  logic                                     job_slot;
  logic                                     job_release;

  logic                                     buf_rd_en;
  logic                                     buf_rd_slot;
  logic      [      LAYER_W-1:0]            buf_rd_layer;
  logic                                     buf_rd_half;
  logic      [SAMPLE_DATA_W-1:0]            buf_rd_data;

  logic                                     beam_rd_en;
  logic      [       BEAM_W-1:0]            beam_rd_beam;
  logic                                     beam_rd_count;
  logic      [        ROW_W-1:0]            beam_rd_row;
  logic                                     beam_rd_loaded;
  logic                                     beam_request;
  logic                                     beam_boundary;

  logic                                     step_valid;
  step_t                                    step;

  logic                                     result_valid;
  logic      [      RSLOT_W-1:0]            result_rslot;
  meta_t                                    result_meta;
  logic      [     HALF_RES-1:0][ROW_W-1:0] result_data;
  logic      [     HALF_RES-1:0]            result_sat;
  logic                                     credit_return;

  logic                                     ingress_busy;
  logic                                     buffer_busy;
  logic                                     table_busy;
  logic                                     sequencer_busy;
  logic                                     mac_busy;
  logic                                     egress_busy;
  logic                                     idle;

  // Each unit drives only its own event fields and holds the others at zero
  assign evt = ingress_evt | table_evt | egress_evt;
  assign idle = !(ingress_busy || buffer_busy || table_busy || sequencer_busy
                  || mac_busy || egress_busy);

  // ===========================================================================
  // Ingress
  // ===========================================================================

  fhc_bfw_ingress #(
      .CFG   (CFG),
      .desc_t(desc_t),
      .job_t (job_t)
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

  // ===========================================================================
  // PRB buffer
  // ===========================================================================

  fhc_bfw_prb_buffer #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_prb_buffer (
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
      .rd_en      (buf_rd_en),
      .rd_slot    (buf_rd_slot),
      .rd_layer   (buf_rd_layer),
      .rd_half    (buf_rd_half),
      .rd_data    (buf_rd_data),
      .busy       (buffer_busy)
  );

  // ===========================================================================
  // Beam table
  // ===========================================================================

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

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  fhc_bfw_sequencer #(
      .CFG   (CFG),
      .job_t (job_t),
      .step_t(step_t)
  ) u_sequencer (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job          (job),
      .job_slot     (job_slot),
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

  // ===========================================================================
  // MAC array
  // ===========================================================================

  fhc_bfw_mac_array #(
      .CFG   (CFG),
      .meta_t(meta_t),
      .step_t(step_t)
  ) u_mac_array (
      .clk          (clk),
      .rst_n        (rst_n),
      .step_valid   (step_valid),
      .step         (step),
      .samples      (buf_rd_data),
      .weights      (beam_rd_row),
      .weights_valid(beam_rd_loaded),
      .result_valid (result_valid),
      .result_rslot (result_rslot),
      .result_meta  (result_meta),
      .result_data  (result_data),
      .result_sat   (result_sat),
      .busy         (mac_busy)
  );

  // ===========================================================================
  // Egress
  // ===========================================================================

  fhc_bfw_egress #(
      .CFG   (CFG),
      .meta_t(meta_t)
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
  // Registers
  // ===========================================================================

  fhc_bfw_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .ctrl       (ctrl),
      .evt        (evt),
      .idle       (idle),
      .irq        (irq)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (CFG.antennas >= WEIGHTS_PER_BEAT && CFG.antennas % WEIGHTS_PER_BEAT == 0)
    else $fatal(1, "antenna count must be a multiple of %0d", WEIGHTS_PER_BEAT);
    assert (CFG.max_layers >= 1 && CFG.max_layers <= DESC_BEAMS)
    else $fatal(1, "largest layer count must be 1 to %0d", DESC_BEAMS);
    assert (CFG.beams >= 1 && CFG.beams <= BEAM_DEPTH)
    else $fatal(1, "beam count must be 1 to %0d", BEAM_DEPTH);
    assert (CFG.prb_limit >= 1 && CFG.prb_limit < (1 << PRB_W))
    else $fatal(1, "PRB limit out of range");
    assert (CFG.desc_depth >= 2 && CFG.desc_depth <= DESC_DEPTH_MAX)
    else $fatal(1, "descriptor queue depth must be 2 to %0d", DESC_DEPTH_MAX);
    assert (CFG.counter_w >= 2 && CFG.counter_w <= APB_DATA_W)
    else $fatal(1, "counter width must be 2 to %0d", APB_DATA_W);
  end

  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_out_tvalid && !m_axis_out_tready |=>
      m_axis_out_tvalid && $stable(
      m_axis_out_tdata
  ) && $stable(
      m_axis_out_tuser
  ) && $stable(
      m_axis_out_tlast
  ))
  else $error("output beat changed while stalled");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) idle |-> !m_axis_out_tvalid)
  else $error("idle with an output beat pending");
`endif

endmodule
