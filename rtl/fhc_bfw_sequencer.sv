// =============================================================================
// fhc_bfw_sequencer.sv : step, pass and credit control of the applicator
// =============================================================================

module fhc_bfw_sequencer
  import fhc_bfw_pkg::*;
#(
    parameter fhc_bfw_cfg_t CFG    = FHC_BFW_CFG_DEFAULT,
    parameter type          job_t  = bfw_job_t,
    parameter type          step_t = bfw_step_t
) (
    input logic clk,
    input logic rst_n,

    // Jobs from the PRB buffer
    input  logic job_valid,
    input  job_t job,
    input  logic job_slot,
    output logic job_release,

    // Sample reads
    output logic               buf_rd_en,
    output logic               buf_rd_slot,
    output logic [LAYER_W-1:0] buf_rd_layer,
    output logic               buf_rd_half,

    // Row reads and PRB boundaries
    output logic              beam_rd_en,
    output logic [BEAM_W-1:0] beam_rd_beam,
    output logic              beam_rd_count,
    input  logic              beam_request,
    output logic              beam_boundary,

    // Steps to the MAC array
    output logic  step_valid,
    output step_t step,

    input logic credit_return,

    output logic busy
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned CREDIT_W = $clog2(RESULT_SLOTS + 1);

  localparam logic [CREDIT_W-1:0] ALL_CREDITS = CREDIT_W'(RESULT_SLOTS);
  localparam logic [ RSLOT_W-1:0] LAST_RSLOT  = RSLOT_W'(RESULT_SLOTS - 1);
  localparam logic [LAYERS_W-1:0] ONE_LAYER   = LAYERS_W'(1);
  localparam logic [LAYERS_W-1:0] TWO_LAYERS  = LAYERS_W'(2);
  // verilog_format: on

  // ===========================================================================
  // Step issue
  // ===========================================================================

  // The position registers hold layer 0 of pass 0 whenever no PRB is in
  // progress, so a job's first step reads them as they are.
  logic                active_q;
  logic                pass_q;
  logic [ LAYER_W-1:0] layer_q;
  logic                last_q;
  logic [  BEAM_W-1:0] beam_q;
  logic                waited_q;
  logic [CREDIT_W-1:0] credits_q;
  logic [ RSLOT_W-1:0] rslot_q;

  logic                single_layer;
  logic                credit_ok;
  logic                step_last;
  logic                start;
  logic                issue;
  logic                pass_end;
  logic                job_end;
  logic [ LAYER_W-1:0] layer_next;
  logic                last_next;

  assign single_layer = (job.layers == ONE_LAYER);
  assign credit_ok    = (credits_q != '0);
  assign step_last    = active_q ? last_q : single_layer;

  // A job starts at once unless the table asks for the boundary, and after
  // one boundary cycle it starts whatever the table asks
  assign start = job_valid && (!beam_request || waited_q);
  assign issue = (active_q || start) && (!step_last || credit_ok);

  assign pass_end = issue && step_last;
  assign job_end = pass_end && pass_q;

  assign layer_next = step_last ? '0 : layer_q + 1'b1;
  assign last_next = step_last ? single_layer : ({1'b0, layer_q} + TWO_LAYERS == job.layers);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      pass_q   <= 1'b0;
      layer_q  <= '0;
      last_q   <= 1'b0;
      waited_q <= 1'b0;
    end else if (issue) begin
      active_q <= !job_end;
      pass_q   <= pass_q ^ step_last;
      layer_q  <= layer_next;
      last_q   <= last_next;
      waited_q <= 1'b0;
    end else begin
      waited_q <= !active_q && job_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      beam_q <= job.beams[layer_next];
    end
  end

  // ===========================================================================
  // Result credits
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= ALL_CREDITS;
      rslot_q   <= '0;
    end else begin
      credits_q <= credits_q - CREDIT_W'(pass_end) + CREDIT_W'(credit_return);
      if (pass_end) begin
        rslot_q <= (rslot_q == LAST_RSLOT) ? '0 : rslot_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Reads and boundaries
  // ===========================================================================

  assign buf_rd_en     = issue;
  assign buf_rd_slot   = job_slot;
  assign buf_rd_layer  = layer_q;
  assign buf_rd_half   = pass_q;

  assign beam_rd_en    = issue;
  assign beam_rd_beam  = active_q ? beam_q : job.beams[0];
  assign beam_rd_count = !pass_q;

  assign beam_boundary = !active_q && !issue;
  assign job_release   = job_end;

  // ===========================================================================
  // Step register
  // ===========================================================================

  logic  step_valid_q;
  step_t step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      step_q.first             <= (layer_q == '0);
      step_q.last              <= step_last;
      step_q.shift             <= job.shift;
      step_q.rslot             <= rslot_q;
      step_q.meta.section_id   <= job.section_id;
      step_q.meta.prb          <= job.prb;
      step_q.meta.half         <= pass_q;
      step_q.meta.section_last <= job.section_last;
    end
  end

  assign step_valid = step_valid_q;
  assign step       = step_q;
  assign busy       = active_q || step_valid_q;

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

  // Expected position of the next step, counted from the job's layer count
  logic [LAYER_W-1:0] expect_layer_q;
  logic               expect_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_layer_q <= '0;
      expect_half_q  <= 1'b0;
    end else if (buf_rd_en) begin
      if (32'(buf_rd_layer) + 1 == 32'(job.layers)) begin
        expect_layer_q <= '0;
        expect_half_q  <= !buf_rd_half;
      end else begin
        expect_layer_q <= buf_rd_layer + 1'b1;
      end
    end
  end

  a_credit_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) pass_end |-> credits_q != '0)
  else $error("last step issued without a credit");

  a_credit_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    credit_return |-> credits_q != ALL_CREDITS)
  else $error("credit returned with every result slot free");

  a_rslot_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rslot_q <= LAST_RSLOT)
  else $error("result slot out of range");

  a_boundary_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    beam_boundary |-> !buf_rd_en && !beam_rd_en)
  else $error("read issued in a boundary cycle");

  a_step_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    buf_rd_en |-> buf_rd_layer == expect_layer_q && buf_rd_half == expect_half_q
      && 32'(buf_rd_layer) < 32'(job.layers))
  else $error("step out of order");

  a_read_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (buf_rd_en || active_q) |-> job_valid)
  else $error("step without a job");

  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) active_q |-> $stable(
      job
  ) && $stable(
      job_slot
  ))
  else $error("job changed while its PRB is in progress");

  a_release_at_end :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    job_release |-> buf_rd_en && buf_rd_half && 32'(buf_rd_layer) + 1 == 32'(job.layers))
  else $error("job released before its last step");

  a_wait_before_last :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    active_q && !buf_rd_en |-> last_q && credits_q == '0)
  else $error("PRB stalled away from a last step");

  a_layers_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    job_valid |-> job.layers != '0 && 32'(job.layers) <= CFG.max_layers)
  else $error("job layer count out of range");
`endif

endmodule
