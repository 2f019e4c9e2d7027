// =============================================================================
// fhc_bfw_prb_buffer.sv : two PRB slots and their job queue
// =============================================================================

module fhc_bfw_prb_buffer
  import fhc_bfw_pkg::*;
#(
    parameter fhc_bfw_cfg_t CFG   = FHC_BFW_CFG_DEFAULT,
    parameter type          job_t = bfw_job_t
) (
    input logic clk,
    input logic rst_n,

    // Fill side, from the ingress
    output logic                     fill_ready,
    input  logic                     fill_write,
    input  logic [      LAYER_W-1:0] fill_layer,
    input  logic                     fill_half,
    input  logic [SAMPLE_DATA_W-1:0] fill_data,
    input  logic                     fill_done,
    input  job_t                     fill_job,

    // Jobs, to the sequencer
    output logic job_valid,
    output job_t job,
    output logic job_slot,
    input  logic job_release,

    // Step reads
    input  logic                     rd_en,
    input  logic                     rd_slot,
    input  logic [      LAYER_W-1:0] rd_layer,
    input  logic                     rd_half,
    output logic [SAMPLE_DATA_W-1:0] rd_data,

    output logic busy
);

  // ===========================================================================
  // Slot ownership
  // ===========================================================================

  // Slots fill in turn and jobs leave in turn, so one pointer on each side
  // keeps the jobs in fill order.
  logic [PRB_SLOTS-1:0] full_q;
  logic                 fill_slot_q;
  logic                 read_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q      <= '0;
      fill_slot_q <= 1'b0;
      read_slot_q <= 1'b0;
    end else begin
      if (fill_done) begin
        full_q[fill_slot_q] <= 1'b1;
        fill_slot_q         <= ~fill_slot_q;
      end
      if (job_release) begin
        full_q[read_slot_q] <= 1'b0;
        read_slot_q         <= ~read_slot_q;
      end
    end
  end

  assign fill_ready = ~full_q[fill_slot_q];
  assign busy       = |full_q;

  // ===========================================================================
  // Jobs
  // ===========================================================================

  job_t jobs_q[PRB_SLOTS];

  always_ff @(posedge clk) begin
    if (fill_done) begin
      jobs_q[fill_slot_q] <= fill_job;
    end
  end

  assign job_valid = full_q[read_slot_q];
  assign job       = jobs_q[read_slot_q];
  assign job_slot  = read_slot_q;

  // ===========================================================================
  // Sample storage
  // ===========================================================================

  logic [BUF_ADDR_W-1:0] wr_addr;
  logic [BUF_ADDR_W-1:0] rd_addr;

  assign wr_addr = {fill_slot_q, fill_layer, fill_half};
  assign rd_addr = {rd_slot, rd_layer, rd_half};

  fhc_ram_1r1w #(
      .DEPTH (BUF_DEPTH),
      .WIDTH (SAMPLE_DATA_W),
      .ADDR_W(BUF_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (fill_write),
      .wr_addr(wr_addr),
      .wr_data(fill_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (BUF_ADDR_W == 1 + LAYER_W + 1)
    else $fatal(1, "PRB buffer address must be slot, layer and half");
  end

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
  else $error("fill while the fill slot is full");

  a_full_slot_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    fill_write |-> !full_q[fill_slot_q])
  else $error("write into a slot that holds a PRB");

  a_release_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) job_release |-> job_valid)
  else $error("release without a job");

  a_read_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    rd_en |-> job_valid && rd_slot == job_slot)
  else $error("read outside the current job's slot");

  a_read_layer_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    rd_en |-> LAYERS_W'(rd_layer) < job.layers)
  else $error("read beyond the job's layer count");

  a_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    full_q != '0 |-> full_q[read_slot_q])
  else $error("job pointer not on the oldest full slot");

  a_fill_after_jobs :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    full_q[fill_slot_q] |-> full_q == '1)
  else $error("fill pointer on a full slot while another is free");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !$isunknown(
      {fill_ready, job_valid, job_slot, busy}
  ))
  else $error("PRB buffer control output unknown");
`endif

endmodule
