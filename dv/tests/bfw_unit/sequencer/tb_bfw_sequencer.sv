// =============================================================================
// tb_bfw_sequencer.sv : applicator sequencer wrapper with flat fields
// =============================================================================

module tb_bfw_sequencer
  import fhc_bfw_pkg::*;
#(
    localparam fhc_bfw_cfg_t CFG     = FHC_BFW_CFG_DEFAULT,
    localparam int unsigned  BEAMS_W = DESC_BEAMS * BEAM_W
) (
    input logic clk,
    input logic rst_n,

    // Job fields
    input  logic                    job_valid,
    input  logic [SECTION_ID_W-1:0] job_section_id,
    input  logic [       PRB_W-1:0] job_prb,
    input  logic                    job_section_last,
    input  logic [     SHIFT_W-1:0] job_shift,
    input  logic [    LAYERS_W-1:0] job_layers,
    input  logic [     BEAMS_W-1:0] job_beams,
    input  logic                    job_slot,
    output logic                    job_release,

    output logic               buf_rd_en,
    output logic               buf_rd_slot,
    output logic [LAYER_W-1:0] buf_rd_layer,
    output logic               buf_rd_half,

    output logic              beam_rd_en,
    output logic [BEAM_W-1:0] beam_rd_beam,
    output logic              beam_rd_count,
    input  logic              beam_request,
    output logic              beam_boundary,

    // Step fields
    output logic                    step_valid,
    output logic                    step_first,
    output logic                    step_last,
    output logic [     SHIFT_W-1:0] step_shift,
    output logic [     RSLOT_W-1:0] step_rslot,
    output logic [SECTION_ID_W-1:0] step_section_id,
    output logic [       PRB_W-1:0] step_prb,
    output logic                    step_half,
    output logic                    step_section_last,

    input logic credit_return,

    output logic busy,

    // Pipeline depth from the package
    output logic [7:0] mac_depth
);

  bfw_job_t  job;
  bfw_step_t step;
  logic      dut_rst_n;

  // Hold the sequencer in reset until the testbench's first reset. The random
  // start state can show a clock edge at time zero with rst_n high.
  logic      reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_n & reset_seen;

  always_comb begin
    job              = '0;
    job.section_id   = job_section_id;
    job.prb          = job_prb;
    job.section_last = job_section_last;
    job.shift        = job_shift;
    job.layers       = job_layers;
    job.beams        = job_beams;
  end

  fhc_bfw_sequencer #(
      .CFG   (CFG),
      .job_t (bfw_job_t),
      .step_t(bfw_step_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (dut_rst_n),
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
      .busy         (busy)
  );

  assign step_first        = step.first;
  assign step_last         = step.last;
  assign step_shift        = step.shift;
  assign step_rslot        = step.rslot;
  assign step_section_id   = step.meta.section_id;
  assign step_prb          = step.meta.prb;
  assign step_half         = step.meta.half;
  assign step_section_last = step.meta.section_last;
  assign mac_depth         = 8'(MAC_DEPTH);

endmodule
