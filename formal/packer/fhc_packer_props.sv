// =============================================================================
// fhc_packer_props.sv : formal harness for the packer and egress FIFO
// =============================================================================

module fhc_packer_props
  import fhc_pkg::*;
#(
    parameter int unsigned BUS_BYTES      = 4,
    parameter int unsigned MAX_REC_BYTES  = 7,
    parameter int unsigned FIFO_DEPTH     = 8,
    parameter int unsigned LEN_W          = 3,
    parameter int unsigned COUNT_W        = 3,
    parameter int unsigned TIMER_W        = 3,
    parameter int unsigned STEADY_TIMEOUT = 2,
    parameter int unsigned HEADER_BOUND   = 7,
    parameter int unsigned CREDIT_BOUND   = 5
) (
    input logic clk,

    // Records
    input logic                       rec_valid,
    input logic [8*MAX_REC_BYTES-1:0] rec_data,
    input logic [          LEN_W-1:0] rec_len,
    input logic [          LEN_W-1:0] rec_hdr_off,
    input logic                       rec_last,
    input logic [      RESERVE_W-1:0] rec_credit,

    // Control and egress
    input logic [TIMER_W-1:0] flush_timeout,
    input logic               m_axis_tready,

    // Choice of the watched byte
    input logic             watch_pick,
    input logic [LEN_W-1:0] watch_index
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned OWED_W = 4;
  localparam int unsigned PEND_W = 8;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned SLOT_W = $clog2(BUS_BYTES + 1);

  // Every record reserves the most beats one record can complete at this
  // size: a residual of BUS_BYTES - 1 plus MAX_REC_BYTES, ending a packet.
  localparam int unsigned RECORD_BEATS = (BUS_BYTES - 1 + MAX_REC_BYTES + BUS_BYTES - 1) / BUS_BYTES;
  localparam int unsigned FLUSH_MARGIN = RECORD_BEATS + 1;

  localparam fhc_cfg_t CFG = '{
      prb_limit: FHC_CFG_DEFAULT.prb_limit,
      desc_fifo_depth: FHC_CFG_DEFAULT.desc_fifo_depth,
      egress_fifo_depth: FIFO_DEPTH,
      flush_timeout_reset: FHC_CFG_DEFAULT.flush_timeout_reset,
      budget_reset: FHC_CFG_DEFAULT.budget_reset,
      global_enable_reset: FHC_CFG_DEFAULT.global_enable_reset,
      stream_enable_reset: FHC_CFG_DEFAULT.stream_enable_reset
  };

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

  logic                   beat_valid;
  logic [8*BUS_BYTES-1:0] beat_data;
  logic [    COUNT_W-1:0] beat_count;
  logic                   beat_last;
  logic                   beat_flush;
  logic [  RESERVE_W-1:0] credit_return;
  logic                   packer_busy;
  logic                   flush_allow;
  logic [    LEVEL_W-1:0] level;

  logic                   m_axis_tvalid;
  logic [8*BUS_BYTES-1:0] m_axis_tdata;
  logic [  BUS_BYTES-1:0] m_axis_tkeep;
  logic                   m_axis_tlast;
  logic                   fifo_busy;

  fhc_packer_core #(
      .CFG          (CFG),
      .BUS_BYTES    (BUS_BYTES),
      .MAX_REC_BYTES(MAX_REC_BYTES),
      .LEN_W        (LEN_W),
      .COUNT_W      (COUNT_W),
      .CREDIT_W     (RESERVE_W),
      .TIMER_W      (TIMER_W)
  ) u_packer_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (rec_valid),
      .rec_data     (rec_data),
      .rec_len      (rec_len),
      .rec_hdr_off  (rec_hdr_off),
      .rec_last     (rec_last),
      .rec_credit   (rec_credit),
      .flush_timeout(flush_timeout),
      .flush_allow  (flush_allow),
      .out_valid    (beat_valid),
      .out_data     (beat_data),
      .out_count    (beat_count),
      .out_last     (beat_last),
      .out_flush    (beat_flush),
      .credit_return(credit_return),
      .busy         (packer_busy)
  );

  fhc_egress_fifo #(
      .CFG      (CFG),
      .BUS_BYTES(BUS_BYTES),
      .COUNT_W  (COUNT_W),
      .LEVEL_W  (LEVEL_W)
  ) u_egress_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (beat_valid),
      .wr_data      (beat_data),
      .wr_count     (beat_count),
      .wr_last      (beat_last),
      .level        (level),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .busy         (fifo_busy)
  );

  // ===========================================================================
  // Admission
  // ===========================================================================

  // Records whose credit has not come back, each holding RECORD_BEATS
  logic [OWED_W-1:0] owed_q;
  logic [OWED_W+1:0] reserved;
  logic              rec_valid_q;

  assign reserved    = (OWED_W + 2)'(owed_q) * (OWED_W + 2)'(RECORD_BEATS);
  assign flush_allow = 32'(level) + 32'(reserved) + FLUSH_MARGIN <= FIFO_DEPTH;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q      <= '0;
      rec_valid_q <= 1'b0;
    end else begin
      owed_q      <= owed_q + OWED_W'(rec_valid) - OWED_W'(credit_return != '0);
      rec_valid_q <= rec_valid;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  always_comb begin
    if (!rst_n) begin
      assume (!rec_valid);
    end
    if (rec_valid) begin
      assume (rec_len != '0 && 32'(rec_len) <= MAX_REC_BYTES && rec_hdr_off < rec_len);
      assume (rec_credit != '0);
      assume (!rec_valid_q);
      assume (32'(level) + 32'(reserved) + RECORD_BEATS <= FIFO_DEPTH);
    end
  end

  // ===========================================================================
  // Byte accounting at the packer output
  // ===========================================================================

  // Bytes are counted where they leave the packer core. The egress FIFO is
  // present for its level, which the admission rule reads, and for TKEEP.

  logic              take;
  logic [SLOT_W-1:0] take_count;
  logic [PEND_W-1:0] taken;
  logic [PEND_W-1:0] pending_q;

  assign take       = beat_valid;
  assign take_count = SLOT_W'(beat_count);
  assign taken      = take ? PEND_W'(take_count) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + (rec_valid ? PEND_W'(rec_len) : '0) - taken;
    end
  end

  // ===========================================================================
  // Watched byte
  // ===========================================================================

  // The watched byte may be any byte of any record. Its distance counts the
  // bytes still to leave ahead of it, so the state stays finite where an
  // absolute stream index would grow without limit.
  logic              watch_start;
  logic              watch_armed_q;
  logic              watch_done_q;
  logic [       7:0] watch_value_q;
  logic [PEND_W-1:0] watch_dist_q;
  logic              watch_hdr_q;
  logic              watch_rec_end_q;
  logic              watch_pkt_end_q;
  logic [ AGE_W-1:0] watch_age_q;
  logic              watch_hit;
  logic [SLOT_W-1:0] watch_slot;
  logic [       7:0] watch_seen;
  logic [       7:0] watch_byte;
  logic              watch_beat_end;

  assign watch_start    = rst_n && rec_valid && watch_pick && !watch_armed_q && !watch_done_q
                          && watch_index < rec_len;
  assign watch_hit      = watch_armed_q && take && watch_dist_q < PEND_W'(take_count);
  assign watch_slot     = SLOT_W'(watch_dist_q);
  assign watch_beat_end = watch_slot == take_count - 1'b1;

  // Byte selects written as loops, because an indexed part-select leaves
  // undefined bits that the AIGER flow refuses.
  always_comb begin
    watch_seen = '0;
    watch_byte = '0;
    for (int b = 0; b < BUS_BYTES; b++) begin
      if (32'(watch_slot) == b) begin
        watch_seen = beat_data[8*b+:8];
      end
    end
    for (int b = 0; b < MAX_REC_BYTES; b++) begin
      if (32'(watch_index) == b) begin
        watch_byte = rec_data[8*b+:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_armed_q <= 1'b0;
      watch_done_q  <= 1'b0;
    end else if (watch_start) begin
      watch_armed_q <= 1'b1;
    end else if (watch_hit) begin
      watch_armed_q <= 1'b0;
      watch_done_q  <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_value_q   <= watch_byte;
      watch_dist_q    <= pending_q - taken + PEND_W'(watch_index);
      watch_hdr_q     <= watch_index == rec_hdr_off;
      watch_rec_end_q <= watch_index == rec_len - 1'b1;
      watch_pkt_end_q <= rec_last && watch_index == rec_len - 1'b1;
      watch_age_q     <= AGE_W'(1);
    end else if (watch_armed_q) begin
      watch_dist_q <= watch_dist_q - taken;
      watch_age_q  <= (&watch_age_q) ? watch_age_q : watch_age_q + 1'b1;
    end
  end

  // ===========================================================================
  // Watched credit
  // ===========================================================================

  // The record holding the watched byte also has its credit watched, with
  // the number of records whose credits must come back first.
  logic                 credit_armed_q;
  logic [RESERVE_W-1:0] credit_value_q;
  logic [   OWED_W-1:0] credit_ahead_q;
  logic [    AGE_W-1:0] credit_age_q;
  logic                 credit_hit;

  assign credit_hit = credit_armed_q && credit_return != '0 && credit_ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_armed_q <= 1'b0;
    end else if (watch_start) begin
      credit_armed_q <= 1'b1;
    end else if (credit_hit) begin
      credit_armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      credit_value_q <= rec_credit;
      credit_ahead_q <= owed_q - OWED_W'(credit_return != '0);
      credit_age_q   <= AGE_W'(1);
    end else if (credit_armed_q) begin
      credit_ahead_q <= credit_ahead_q - OWED_W'(credit_return != '0);
      credit_age_q   <= (&credit_age_q) ? credit_age_q : credit_age_q + 1'b1;
    end
  end

  // ===========================================================================
  // Steady egress
  // ===========================================================================

  // Set while TREADY has been high and the timeout at STEADY_TIMEOUT in
  // every cycle since reset; the progress bounds hold only then.
  logic steady_q = 1'b1;

  always_ff @(posedge clk) begin
    if (rst_n && (!m_axis_tready || 32'(flush_timeout) != STEADY_TIMEOUT)) begin
      steady_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Conservation and order
  a_byte_value :
  assert property (@(posedge clk) !rst_n || !watch_hit || watch_seen == watch_value_q);

  a_no_invented :
  assert property (@(posedge clk) !rst_n || !take || PEND_W'(take_count) <= pending_q);

  a_watch_in_flight :
  assert property (@(posedge clk) !rst_n || !watch_armed_q || watch_dist_q < pending_q);

  // Packet boundaries
  a_packet_end :
  assert property (@(posedge clk)
    !rst_n || !watch_hit || ((watch_beat_end && beat_last) == watch_pkt_end_q));

  a_flush_cut :
  assert property (@(posedge clk)
    !rst_n || !watch_hit || !watch_beat_end || beat_last || 32'(take_count) == BUS_BYTES
    || watch_rec_end_q);

  // Beat shape
  a_keep_contiguous :
  assert property (@(posedge clk)
    !rst_n || !m_axis_tvalid || (m_axis_tkeep[0] && (m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0));

  // Progress with TREADY high
  a_header_progress :
  assert property (@(posedge clk)
    !rst_n || !steady_q || !watch_armed_q || !watch_hdr_q || 32'(watch_age_q) <= HEADER_BOUND);

  a_credit_progress :
  assert property (@(posedge clk)
    !rst_n || !steady_q || !credit_armed_q || 32'(credit_age_q) <= CREDIT_BOUND);

  // Credits and FIFO room
  a_credit_value :
  assert property (@(posedge clk) !rst_n || !credit_hit || credit_return == credit_value_q);

  a_credit_owed :
  assert property (@(posedge clk) !rst_n || credit_return == '0 || owed_q != '0);

  a_fifo_room :
  assert property (@(posedge clk) !rst_n || !beat_valid || 32'(level) < FIFO_DEPTH);

  // ===========================================================================
  // Covers
  // ===========================================================================

  c_packet_end :
  cover property (@(posedge clk) rst_n && watch_hit && watch_pkt_end_q && watch_slot != '0);

  c_flush_cut :
  cover property (@(posedge clk)
    rst_n && watch_hit && watch_beat_end && !beat_last && 32'(take_count) < BUS_BYTES);

  c_header_late :
  cover property (@(posedge clk)
    rst_n && steady_q && watch_hit && watch_hdr_q && 32'(watch_age_q) == HEADER_BOUND);

  c_fifo_full :
  cover property (@(posedge clk) rst_n && 32'(level) == FIFO_DEPTH - 1 && beat_valid);

endmodule
