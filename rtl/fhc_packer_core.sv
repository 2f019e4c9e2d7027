// =============================================================================
// fhc_packer_core.sv : byte packer with residual, flush and credits
// =============================================================================

module fhc_packer_core
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t    CFG           = FHC_CFG_DEFAULT,
    parameter int unsigned BUS_BYTES     = EGRESS_BYTES,
    parameter int unsigned MAX_REC_BYTES = MAX_RECORD_BYTES,
    parameter int unsigned LEN_W         = RECORD_LEN_W,
    parameter int unsigned COUNT_W       = KEEP_COUNT_W,
    parameter int unsigned CREDIT_W      = RESERVE_W,
    parameter int unsigned TIMER_W       = TIMEOUT_W,
    parameter int unsigned OUT_DEPTH     = 3
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Records, at most one every two cycles
    input logic                       rec_valid,
    input logic [8*MAX_REC_BYTES-1:0] rec_data,
    input logic [          LEN_W-1:0] rec_len,
    input logic [          LEN_W-1:0] rec_hdr_off,
    input logic                       rec_last,
    input logic [       CREDIT_W-1:0] rec_credit,

    // Flush control
    input logic [TIMER_W-1:0] flush_timeout,
    input logic               flush_allow,

    // Beats, one per cycle, never stalled
    output logic                   out_valid,
    output logic [8*BUS_BYTES-1:0] out_data,
    output logic [    COUNT_W-1:0] out_count,
    output logic                   out_last,
    output logic                   out_flush,

    output logic [CREDIT_W-1:0] credit_return,
    output logic                busy
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned RES_W = $clog2(BUS_BYTES);
  localparam int unsigned SPAN = BUS_BYTES - 1 + MAX_REC_BYTES;
  localparam int unsigned NUM_SLOTS = (SPAN + BUS_BYTES - 1) / BUS_BYTES;
  localparam int unsigned WIDE_BYTES = NUM_SLOTS * BUS_BYTES;
  localparam int unsigned TOTAL_W = $clog2(SPAN + 1);
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS + 1);
  localparam int unsigned OCC_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned DATA_W = 8 * BUS_BYTES;
  localparam int unsigned TALLY_W = 5;
  localparam int unsigned CQ_DEPTH = 4;
  localparam int unsigned CQ_W = $clog2(CQ_DEPTH);

  typedef struct packed {
    logic               last;
    logic               flush;
    logic [COUNT_W-1:0] count;
    logic [DATA_W-1:0]  data;
  } beat_t;

  typedef struct packed {
    logic [CREDIT_W-1:0] credit;
    logic [TALLY_W-1:0]  target;
  } credit_t;

  // ===========================================================================
  // Residual state
  // ===========================================================================

  logic [       RES_W-1:0] res_count_q;
  logic [      DATA_W-1:0] res_data_q;
  logic                    hdr_pending_q;
  logic [     TIMER_W-1:0] hdr_age_q;

  // ===========================================================================
  // Alignment of the record to the residual
  // ===========================================================================

  logic [8*WIDE_BYTES-1:0] shifted;
  logic [8*WIDE_BYTES-1:0] combined;
  logic [     TOTAL_W-1:0] total;
  logic [     TOTAL_W-1:0] hdr_pos;
  logic [      SLOT_W-1:0] full_beats;
  logic [      SLOT_W-1:0] hdr_beat;
  logic [       RES_W-1:0] tail;

  assign shifted    = (8 * WIDE_BYTES)'(rec_data) << {res_count_q, 3'b000};
  assign total      = TOTAL_W'(res_count_q) + TOTAL_W'(rec_len);
  assign hdr_pos    = TOTAL_W'(res_count_q) + TOTAL_W'(rec_hdr_off);
  assign full_beats = SLOT_W'(total >> RES_W);
  assign hdr_beat   = SLOT_W'(hdr_pos >> RES_W);
  assign tail       = total[RES_W-1:0];

  always_comb begin
    combined = shifted;
    for (int b = 0; b < BUS_BYTES; b++) begin
      if (b < 32'(res_count_q)) begin
        combined[8*b+:8] = res_data_q[8*b+:8];
      end
    end
  end

  // ===========================================================================
  // Beats made this cycle
  // ===========================================================================

  // A flush never shares a cycle with a record, so the flush beat is the
  // only beat of its cycle. It also waits for the output buffer to hold at
  // most one beat, which puts it in the FIFO before a second PRB can be
  // admitted against a level that does not yet count it.
  logic               flush_due;
  logic               flush_now;
  beat_t              made       [NUM_SLOTS];
  logic  [SLOT_W-1:0] made_count;
  logic  [ OCC_W-1:0] occ_q;

  assign flush_due = hdr_pending_q && (flush_timeout != '0) && (hdr_age_q >= flush_timeout);
  assign flush_now = flush_due && !rec_valid && flush_allow && (occ_q <= OCC_W'(1));

  always_comb begin
    made_count = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      made[s] = '{
          last: 1'b0,
          flush: 1'b0,
          count: COUNT_W'(BUS_BYTES),
          data: combined[DATA_W*s+:DATA_W]
      };
    end

    if (flush_now) begin
      made[0]    = '{last: 1'b0, flush: 1'b1, count: COUNT_W'(res_count_q), data: res_data_q};
      made_count = SLOT_W'(1);
    end else if (rec_valid) begin
      made_count = full_beats;
      if (rec_last && tail != '0) begin
        made_count = full_beats + 1'b1;
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (SLOT_W'(s) == full_beats) begin
            made[s].count = COUNT_W'(tail);
            made[s].last  = 1'b1;
          end
        end
      end else if (rec_last) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (SLOT_W'(s + 1) == full_beats) begin
            made[s].last = 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Residual update
  // ===========================================================================

  logic [DATA_W-1:0] res_data_next;

  always_comb begin
    res_data_next = combined[DATA_W-1:0];
    for (int s = 1; s < NUM_SLOTS; s++) begin
      if (SLOT_W'(s) == full_beats) begin
        res_data_next = combined[DATA_W*s+:DATA_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid) begin
      res_data_q <= res_data_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_count_q   <= '0;
      hdr_pending_q <= 1'b0;
      hdr_age_q     <= '0;
    end else if (flush_now) begin
      res_count_q   <= '0;
      hdr_pending_q <= 1'b0;
      hdr_age_q     <= '0;
    end else if (rec_valid) begin
      res_count_q <= rec_last ? '0 : tail;
      if (rec_last) begin
        hdr_pending_q <= 1'b0;
        hdr_age_q     <= '0;
      end else if (full_beats == '0 && hdr_pending_q) begin
        hdr_age_q <= (&hdr_age_q) ? hdr_age_q : hdr_age_q + 1'b1;
      end else begin
        hdr_pending_q <= (hdr_beat == full_beats);
        hdr_age_q     <= TIMER_W'(1);
      end
    end else if (hdr_pending_q && !(&hdr_age_q)) begin
      hdr_age_q <= hdr_age_q + 1'b1;
    end
  end

  // ===========================================================================
  // Output buffer
  // ===========================================================================

  // Entries sit at 0 to occ_q - 1 and the head leaves every cycle, so the
  // buffer shifts down by one whenever it holds anything.
  beat_t             buffer_q   [OUT_DEPTH];
  logic  [OCC_W-1:0] keep_count;
  logic  [  OCC_W:0] occ_next;

  assign keep_count = (occ_q != '0) ? occ_q - 1'b1 : '0;
  assign occ_next   = (OCC_W + 1)'(keep_count) + (OCC_W + 1)'(made_count);

  always_ff @(posedge clk) begin
    for (int e = 0; e < OUT_DEPTH; e++) begin
      if (OCC_W'(e) < keep_count) begin
        if (e + 1 < OUT_DEPTH) begin
          buffer_q[e] <= buffer_q[e+1];
        end
      end else begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (32'(keep_count) + s == e && SLOT_W'(s) < made_count) begin
            buffer_q[e] <= made[s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_q <= '0;
    end else begin
      occ_q <= OCC_W'(occ_next);
    end
  end

  assign out_valid = (occ_q != '0);
  assign out_data  = buffer_q[0].data;
  assign out_count = buffer_q[0].count;
  assign out_last  = buffer_q[0].last;
  assign out_flush = buffer_q[0].flush;

  // ===========================================================================
  // Credit return
  // ===========================================================================

  // Each record's credit waits until the beats made up to and including its
  // own have left the buffer. The tallies are compared one cycle after the
  // last write, when the FIFO level already counts it.
  logic    [TALLY_W-1:0] made_tally_q;
  logic    [TALLY_W-1:0] sent_tally_q;
  credit_t               cq_q         [CQ_DEPTH];
  logic    [   CQ_W-1:0] cq_wr_q;
  logic    [   CQ_W-1:0] cq_rd_q;
  logic    [     CQ_W:0] cq_count_q;
  logic    [TALLY_W-1:0] head_gap;
  logic                  cq_pop;
  logic                  cq_push;

  assign cq_push  = rec_valid;
  assign head_gap = cq_q[cq_rd_q].target - sent_tally_q;
  assign cq_pop   = (cq_count_q != '0) && (head_gap == '0 || head_gap[TALLY_W-1]);

  always_ff @(posedge clk) begin
    if (cq_push) begin
      cq_q[cq_wr_q] <= '{credit: rec_credit, target: made_tally_q + TALLY_W'(made_count)};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      made_tally_q  <= '0;
      sent_tally_q  <= '0;
      cq_wr_q       <= '0;
      cq_rd_q       <= '0;
      cq_count_q    <= '0;
      credit_return <= '0;
    end else begin
      made_tally_q  <= made_tally_q + TALLY_W'(made_count);
      sent_tally_q  <= sent_tally_q + TALLY_W'(out_valid);
      cq_wr_q       <= cq_wr_q + CQ_W'(cq_push);
      cq_rd_q       <= cq_rd_q + CQ_W'(cq_pop);
      cq_count_q    <= cq_count_q + (CQ_W + 1)'(cq_push) - (CQ_W + 1)'(cq_pop);
      credit_return <= cq_pop ? cq_q[cq_rd_q].credit : '0;
    end
  end

  assign busy = (res_count_q != '0) | (occ_q != '0) | (cq_count_q != '0) | (credit_return != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Checks start at the first reset, because a simulator may clock the
  // random start state before it.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  logic [15:0] credit_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_owed_q <= '0;
    end else begin
      credit_owed_q <= credit_owed_q + 16'(rec_valid ? rec_credit : '0) - 16'(credit_return);
    end
  end

  a_rec_len :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    rec_valid |-> rec_len != '0 && 32'(rec_len) <= MAX_REC_BYTES && rec_hdr_off < rec_len)
  else $error("record length out of range");

  a_rec_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rec_valid |=> !rec_valid)
  else $error("records closer than two cycles");

  a_buffer_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) 32'(occ_next) <= OUT_DEPTH)
  else $error("packer output buffer overflow");

  a_credit_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    cq_push && !cq_pop |-> 32'(cq_count_q) < CQ_DEPTH)
  else $error("credit queue overflow");

  a_credit_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    credit_owed_q >= 16'(credit_return) && credit_owed_q < 16'd64)
  else $error("credit returned that was not owed");

  a_credit_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    cq_count_q != '0 |-> head_gap[TALLY_W-1] || 32'(head_gap) <= OUT_DEPTH)
  else $error("credit tally out of step with the output buffer");

  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    out_valid |-> out_count != '0 && 32'(out_count) <= BUS_BYTES)
  else $error("packer beat with no bytes or too many");

  a_partial_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    out_valid && 32'(out_count) < BUS_BYTES |-> out_last || out_flush)
  else $error("partial beat without packet end or flush");

  a_flush_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) flush_now |-> flush_allow)
  else $error("flush without FIFO room");
`endif

endmodule
