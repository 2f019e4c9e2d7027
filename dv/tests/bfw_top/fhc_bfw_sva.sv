// =============================================================================
// fhc_bfw_sva.sv : PRB slot, result credit and table write checker
// =============================================================================

module fhc_bfw_sva
  import fhc_bfw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PRB buffer fill side and its RAM write slot
    input logic                         fill_ready,
    input logic                         fill_write,
    input logic     [      LAYER_W-1:0] fill_layer,
    input logic                         fill_half,
    input logic     [SAMPLE_DATA_W-1:0] fill_data,
    input logic                         fill_done,
    input bfw_job_t                     fill_job,
    input logic                         buf_wr_en,
    input logic                         buf_wr_slot,

    // Jobs and sample reads
    input logic                         job_valid,
    input bfw_job_t                     job,
    input logic                         job_slot,
    input logic                         job_release,
    input logic                         buf_rd_en,
    input logic                         buf_rd_slot,
    input logic     [      LAYER_W-1:0] buf_rd_layer,
    input logic                         buf_rd_half,
    input logic     [SAMPLE_DATA_W-1:0] buf_rd_data,

    // Beam table RAM and valid bits
    input logic                  table_ram_en,
    input logic                  table_ram_we,
    input logic [BEAM_DEPTH-1:0] table_valid,

    // Steps, results and credits
    input logic                    step_valid,
    // verilator lint_off UNUSEDSIGNAL
    input bfw_step_t               step,
    // verilator lint_on UNUSEDSIGNAL
    input logic                    result_valid,
    input logic      [RSLOT_W-1:0] result_rslot,
    input logic                    credit_return,

    // Antenna samples
    input logic                  m_axis_out_tvalid,
    input logic                  m_axis_out_tready,
    input logic [OUT_USER_W-1:0] m_axis_out_tuser,
    input logic                  m_axis_out_tlast
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned RING      = 4;
  localparam int unsigned RING_W    = $clog2(RING);
  localparam int unsigned BEATS     = 2 * DESC_BEAMS;
  localparam int unsigned BEAT_W    = $clog2(BEATS);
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

  // Checks start at the first reset, because a simulator may clock the
  // random start state before it.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  // ===========================================================================
  // PRB scoreboard
  // ===========================================================================

  // Jobs are kept in fill order with the beats and the slot they were
  // written with. The oldest one not released is the one the buffer offers.
  logic     [             31:0] filled_q;
  logic     [             31:0] released_q;
  logic     [             31:0] held;
  logic     [       BEAT_W-1:0] fill_beat;
  logic                         open_q;
  logic                         open_slot_q;
  bfw_job_t                     ring_job_q  [RING];
  logic                         ring_slot_q [RING];
  logic     [SAMPLE_DATA_W-1:0] ring_data_q [RING] [BEATS];
  logic     [       RING_W-1:0] fill_entry;
  logic     [       RING_W-1:0] head_entry;
  bfw_job_t                     head_job;
  logic                         head_slot;

  assign held       = filled_q - released_q;
  assign fill_beat  = {fill_layer, fill_half};
  assign fill_entry = RING_W'(filled_q);
  assign head_entry = RING_W'(released_q);
  assign head_job   = ring_job_q[head_entry];
  assign head_slot  = ring_slot_q[head_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q   <= '0;
      released_q <= '0;
      open_q     <= 1'b0;
    end else begin
      filled_q   <= filled_q + 32'(fill_done);
      released_q <= released_q + 32'(job_release);
      open_q     <= (open_q || buf_wr_en) && !fill_done;
    end
  end

  always_ff @(posedge clk) begin
    if (buf_wr_en) begin
      open_slot_q <= buf_wr_slot;
    end
    if (fill_write) begin
      ring_data_q[fill_entry][fill_beat] <= fill_data;
    end
    if (fill_done) begin
      ring_job_q[fill_entry]  <= fill_job;
      ring_slot_q[fill_entry] <= open_q ? open_slot_q : buf_wr_slot;
    end
  end

  // Expected read data, one cycle after the read
  logic                     read_q;
  logic [SAMPLE_DATA_W-1:0] read_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= buf_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (buf_rd_en) begin
      read_expect_q <= ring_data_q[head_entry][{buf_rd_layer, buf_rd_half}];
    end
  end

  // ===========================================================================
  // Assertions: PRB slots
  // ===========================================================================

  // No write into a slot that holds a job not yet released
  a_write_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    buf_wr_en |-> held == 0 || (held == 1 && buf_wr_slot != head_slot))
  else $error("PRB buffer write into slot %0d, which holds an unreleased job", buf_wr_slot);

  a_write_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    buf_wr_en && open_q |-> buf_wr_slot == open_slot_q)
  else $error("beats of one PRB written into both slots");

  // Jobs leave in fill order, each once, read from their own slot
  a_job_head :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    job_valid |-> held != 0 && job == head_job && job_slot == head_slot)
  else $error("job %0d offered out of fill order", released_q);

  a_job_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) job_valid == (held != 0))
  else $error("job valid with %0d jobs held", held);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) job_release |-> held != 0)
  else $error("release with no job held");

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) held <= PRB_SLOTS)
  else $error("%0d jobs held in %0d slots", held, PRB_SLOTS);

  a_fill_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    fill_ready == (held < PRB_SLOTS))
  else $error("fill_ready wrong with %0d jobs held", held);

  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    buf_rd_en |-> held != 0 && buf_rd_slot == head_slot)
  else $error("sample read outside the oldest job's slot");

  a_read_own_data :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    read_q |-> buf_rd_data == read_expect_q)
  else $error("sample read returned data its job did not write");

  // ===========================================================================
  // Assertions: table writes at PRB boundaries
  // ===========================================================================

  // A PRB is in progress from the cycle of its first step to its release
  logic                  in_job_q;
  logic                  in_job;
  logic                  in_job_last_q;
  logic [BEAM_DEPTH-1:0] valid_last_q;

  assign in_job = in_job_q || buf_rd_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_job_q      <= 1'b0;
      in_job_last_q <= 1'b0;
    end else begin
      in_job_q      <= in_job && !job_release;
      in_job_last_q <= in_job;
    end
  end

  always_ff @(posedge clk) begin
    valid_last_q <= table_valid;
  end

  a_no_write_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    in_job |-> !(table_ram_en && table_ram_we))
  else $error("beam table written while a PRB is in progress");

  a_valid_held_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    in_job_last_q |-> table_valid == valid_last_q)
  else $error("beam valid bits changed while a PRB is in progress");

  // ===========================================================================
  // Result slot scoreboard
  // ===========================================================================

  // Each last step reserves the next slot in round-robin order, which holds
  // a result from its landing until the credit of its sixth beat.
  logic                        reserve;
  logic                        take;
  // verilator lint_off UNUSEDSIGNAL
  bfw_out_user_t               out_user;
  // verilator lint_on UNUSEDSIGNAL
  bfw_meta_t                   send_meta;
  logic          [       31:0] reserved_q;
  slot_state_e                 state_q        [RESULT_SLOTS];
  bfw_meta_t                   meta_q         [RESULT_SLOTS];
  logic          [RSLOT_W-1:0] reserve_slot_q;
  logic          [RSLOT_W-1:0] land_slot_q;
  logic          [RSLOT_W-1:0] send_slot_q;
  logic          [        2:0] beat_q;
  logic                        last_issue_q;
  logic          [RSLOT_W-1:0] last_slot_q;
  bfw_meta_t                   reserve_meta;

  assign reserve   = buf_rd_en && LAYERS_W'(buf_rd_layer) + 1'b1 == job.layers;
  assign take      = m_axis_out_tvalid && m_axis_out_tready;
  assign out_user  = bfw_out_user_t'(m_axis_out_tuser);
  assign send_meta = meta_q[send_slot_q];

  always_comb begin
    reserve_meta              = '0;
    reserve_meta.section_id   = job.section_id;
    reserve_meta.prb          = job.prb;
    reserve_meta.half         = buf_rd_half;
    reserve_meta.section_last = job.section_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q     <= '0;
      reserve_slot_q <= '0;
      land_slot_q    <= '0;
      send_slot_q    <= '0;
      beat_q         <= '0;
      last_issue_q   <= 1'b0;
      for (int slot = 0; slot < RESULT_SLOTS; slot++) begin
        state_q[slot] <= SLOT_FREE;
      end
    end else begin
      reserved_q   <= reserved_q + 32'(reserve) - 32'(credit_return);
      last_issue_q <= reserve;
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
      meta_q[reserve_slot_q] <= reserve_meta;
      last_slot_q            <= reserve_slot_q;
    end
  end

  // ===========================================================================
  // Assertions: result credits
  // ===========================================================================

  a_credit_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    reserve |-> reserved_q < RESULT_SLOTS)
  else $error("last step issued with all %0d result slots reserved", RESULT_SLOTS);

  a_credit_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    credit_return |-> reserved_q != 0)
  else $error("credit returned with no result slot reserved");

  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    reserve |-> state_q[reserve_slot_q] == SLOT_FREE)
  else $error("result slot %0d reserved before its credit returned", reserve_slot_q);

  a_step_rslot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    step_valid && step.last |-> last_issue_q && step.rslot == last_slot_q
      && step.meta == meta_q[last_slot_q])
  else $error("last step carries result slot %0d, expected %0d", step.rslot, last_slot_q);

  a_land_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    result_valid |-> result_rslot == land_slot_q && state_q[land_slot_q] == SLOT_MAC)
  else
    $error(
        "result landed on slot %0d, expected reserved empty slot %0d", result_rslot, land_slot_q
    );

  a_send_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    take |-> state_q[send_slot_q] == SLOT_HELD)
  else $error("output beat taken from result slot %0d, which holds no result", send_slot_q);

  a_send_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    take |-> out_user.section_id == send_meta.section_id && out_user.prb == send_meta.prb
      && out_user.reserved == '0
      && 32'(out_user.re) == (send_meta.half ? HALF_RES : 0) + 32'(beat_q)
      && m_axis_out_tlast == (send_meta.section_last && send_meta.half
                              && 32'(beat_q) == HALF_RES - 1))
  else
    $error(
        "output beat of section %0d PRB %0d RE %0d out of reservation order",
        out_user.section_id,
        out_user.prb,
        out_user.re
    );

  a_credit_once :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    credit_return == (take && 32'(beat_q) == HALF_RES - 1))
  else $error("credit return not on the sixth beat of a result slot");

endmodule

bind fhc_bfw_top fhc_bfw_sva u_bfw_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .fill_ready       (fill_ready),
    .fill_write       (fill_write),
    .fill_layer       (fill_layer),
    .fill_half        (fill_half),
    .fill_data        (fill_data),
    .fill_done        (fill_done),
    .fill_job         (fill_job),
    .buf_wr_en        (u_prb_buffer.u_ram.wr_en),
    .buf_wr_slot      (u_prb_buffer.u_ram.wr_addr[BUF_ADDR_W-1]),
    .job_valid        (job_valid),
    .job              (job),
    .job_slot         (job_slot),
    .job_release      (job_release),
    .buf_rd_en        (buf_rd_en),
    .buf_rd_slot      (buf_rd_slot),
    .buf_rd_layer     (buf_rd_layer),
    .buf_rd_half      (buf_rd_half),
    .buf_rd_data      (buf_rd_data),
    .table_ram_en     (u_beam_table.u_ram.en),
    .table_ram_we     (u_beam_table.u_ram.we),
    .table_valid      (u_beam_table.valid_q),
    .step_valid       (step_valid),
    .step             (step),
    .result_valid     (result_valid),
    .result_rslot     (result_rslot),
    .credit_return    (credit_return),
    .m_axis_out_tvalid(m_axis_out_tvalid),
    .m_axis_out_tready(m_axis_out_tready),
    .m_axis_out_tuser (m_axis_out_tuser),
    .m_axis_out_tlast (m_axis_out_tlast)
);
