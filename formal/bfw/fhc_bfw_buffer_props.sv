// =============================================================================
// fhc_bfw_buffer_props.sv : formal harness for the PRB buffer slots
// =============================================================================

module fhc_bfw_buffer_props
  import fhc_bfw_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16,
    parameter int unsigned TAG_BITS   = 2
) (
    input logic clk,

    // Fill side
    input logic                         fill_write,
    input logic                         fill_done,
    input logic     [SAMPLE_DATA_W-1:0] fill_data,
    input bfw_job_t                     fill_job,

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

  // verilog_format: off
  localparam int unsigned BEAT_W  = LAYER_W + 1;
  localparam int unsigned MARK_W  = TAG_BITS + BEAT_W;
  localparam int unsigned COUNT_W = 2;
  // verilog_format: on

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  logic                         fill_ready;
  logic                         job_valid;
  bfw_job_t                     job;
  logic                         job_slot;
  logic     [SAMPLE_DATA_W-1:0] rd_data;
  logic                         busy;
  logic     [      LAYER_W-1:0] fill_layer;
  logic                         fill_half;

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
      .busy       (busy)
  );

  logic ram_write;
  logic ram_slot;

  assign ram_write = u_buffer.u_ram.wr_en;
  assign ram_slot  = u_buffer.u_ram.wr_addr[BUF_ADDR_W-1];

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  // Jobs are tagged with their fill count in section_id, so the k-th release
  // must carry tag k. Each entry also keeps the slot its beats went to.
  logic     [  COUNT_W-1:0] held_q;
  logic     [ TAG_BITS-1:0] filled_q;
  logic     [ TAG_BITS-1:0] released_q;
  logic     [   BEAT_W-1:0] beat_q;
  logic                     open_slot_q;
  bfw_job_t [PRB_SLOTS-1:0] queue_job_q;
  logic     [PRB_SLOTS-1:0] queue_slot_q;

  logic                     head;
  logic                     tail;
  logic                     fill_slot;

  assign head       = released_q[0];
  assign tail       = filled_q[0];
  assign fill_slot  = (beat_q == '0) ? ram_slot : open_slot_q;
  assign fill_layer = beat_q[BEAT_W-1:1];
  assign fill_half  = beat_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q     <= '0;
      filled_q   <= '0;
      released_q <= '0;
      beat_q     <= '0;
    end else begin
      held_q     <= held_q + COUNT_W'(fill_done) - COUNT_W'(job_release);
      filled_q   <= filled_q + TAG_BITS'(fill_done);
      released_q <= released_q + TAG_BITS'(job_release);
      if (fill_done) begin
        beat_q <= '0;
      end else if (fill_write) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_write) begin
      open_slot_q <= fill_slot;
    end
    if (fill_done) begin
      queue_job_q[tail]  <= fill_job;
      queue_slot_q[tail] <= fill_slot;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The ingress fills only while fill_ready is high, writes a PRB's beats in
  // layer and half order, and marks it done with its last beat. The ingress
  // task proves these rules of the real ingress. The low bits of every beat
  // carry the job's tag and the beat's address.
  logic [MARK_W-1:0] fill_mark;

  assign fill_mark = {filled_q, beat_q};

  always_comb begin
    if (rst_n) begin
      assume (fill_ready || !(fill_write || fill_done));
      assume (!fill_done || fill_write);
      assume (!fill_write || 32'(beat_q) < 2 * MAX_LAYERS);
      assume (!fill_done || (fill_half && LAYERS_W'(fill_layer) + 1'b1 == fill_job.layers));
      assume (fill_job.section_id[TAG_BITS-1:0] == filled_q);
      assume (fill_data[MARK_W-1:0] == fill_mark);
    end else begin
      assume (!fill_write && !fill_done && !rd_en && !job_release);
    end
  end

  // The sequencer reads and releases only the current job, within its layers
  always_comb begin
    if (rst_n) begin
      assume (job_valid || !(rd_en || job_release));
      assume (!rd_en || LAYERS_W'(rd_layer) < job.layers);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A read returns the beat its own job wrote, so no later fill overwrote it
  logic              read_q;
  logic [MARK_W-1:0] read_mark_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= rd_en;
    end
    if (rd_en) begin
      read_mark_q <= {released_q, rd_layer, rd_half};
    end
  end

  a_read_own_data :
  assert property (@(posedge clk) !rst_n || !read_q || rd_data[MARK_W-1:0] == read_mark_q);

  // No write into a slot whose job is not released
  a_write_free_slot :
  assert property (@(posedge clk)
    !rst_n || !ram_write || held_q == '0 || (held_q == COUNT_W'(1) && ram_slot != queue_slot_q[head]));

  a_write_one_slot :
  assert property (@(posedge clk) !rst_n || !ram_write || beat_q == '0 || ram_slot == open_slot_q);

  // Jobs leave in fill order, each once
  a_release_order :
  assert property (@(posedge clk)
    !rst_n || !job_release || job.section_id[TAG_BITS-1:0] == released_q);

  a_job_head :
  assert property (@(posedge clk)
    !rst_n || !job_valid || (job == queue_job_q[head] && job_slot == queue_slot_q[head]));

  a_job_valid :
  assert property (@(posedge clk) !rst_n || job_valid == (held_q != '0));

  // Room is shown exactly while a slot is free
  a_fill_ready :
  assert property (@(posedge clk) !rst_n || fill_ready == (held_q < COUNT_W'(PRB_SLOTS)));

  a_held_range :
  assert property (@(posedge clk) !rst_n || held_q <= COUNT_W'(PRB_SLOTS));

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

  c_both_full :
  cover property (@(posedge clk) rst_n && held_q == COUNT_W'(PRB_SLOTS) && rd_en);

  c_write_after_release :
  cover property (@(posedge clk) rst_n && released_last_q && ram_write && held_q == COUNT_W'(1));

  c_fill_and_release :
  cover property (@(posedge clk) rst_n && fill_done && job_release && held_q == COUNT_W'(1));

  c_third_job :
  cover property (@(posedge clk) rst_n && job_release && released_q == TAG_BITS'(2));

endmodule
