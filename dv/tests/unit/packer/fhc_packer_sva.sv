// =============================================================================
// fhc_packer_sva.sv : packer byte, boundary and progress checker
// =============================================================================

module fhc_packer_sva
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t    CFG           = FHC_CFG_DEFAULT,
    parameter int unsigned BUS_BYTES     = EGRESS_BYTES,
    parameter int unsigned MAX_REC_BYTES = MAX_RECORD_BYTES,
    parameter int unsigned LEN_W         = RECORD_LEN_W,
    parameter int unsigned COUNT_W       = KEEP_COUNT_W,
    parameter int unsigned TIMER_W       = TIMEOUT_W,
    parameter int unsigned NUM_WATCH     = 4,
    parameter int unsigned HEADER_SLACK  = 5,
    parameter int unsigned CREDIT_BOUND  = 8
) (
    input logic clk,
    input logic rst_n,

    // Records
    input logic                       rec_valid,
    input logic [8*MAX_REC_BYTES-1:0] rec_data,
    input logic [          LEN_W-1:0] rec_len,
    input logic [          LEN_W-1:0] rec_hdr_off,
    input logic                       rec_last,
    input logic [      RESERVE_W-1:0] rec_credit,
    input logic [        TIMER_W-1:0] flush_timeout,
    input logic                       flush_allow,

    // Packer output and credits
    input logic                   beat_valid,
    input logic [8*BUS_BYTES-1:0] beat_data,
    input logic [    COUNT_W-1:0] beat_count,
    input logic                   beat_last,
    input logic [  RESERVE_W-1:0] credit_return,

    // Egress
    input logic                 m_axis_tvalid,
    input logic                 m_axis_tready,
    input logic [BUS_BYTES-1:0] m_axis_tkeep
);

  localparam int unsigned PEND_W = 16;
  localparam int unsigned AGE_W = 16;
  localparam int unsigned OWED_W = 16;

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
  // Byte and credit accounting
  // ===========================================================================

  logic [PEND_W-1:0] pending_q;
  logic [PEND_W-1:0] taken;
  logic [OWED_W-1:0] owed_q;
  logic              returned;

  assign taken    = beat_valid ? PEND_W'(beat_count) : '0;
  assign returned = credit_return != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      owed_q    <= '0;
    end else begin
      pending_q <= pending_q + (rec_valid ? PEND_W'(rec_len) : '0) - taken;
      owed_q    <= owed_q + OWED_W'(rec_valid) - OWED_W'(returned);
    end
  end

  // ===========================================================================
  // Steady egress
  // ===========================================================================

  // Progress is checked only while TREADY is high, the flush is allowed and
  // the timeout is nonzero and unchanged.
  logic               steady;
  logic [TIMER_W-1:0] timeout_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= '0;
    end else begin
      timeout_q <= flush_timeout;
    end
  end

  assign steady = m_axis_tready && flush_allow && flush_timeout != '0 && flush_timeout == timeout_q;

  // ===========================================================================
  // Pick generator
  // ===========================================================================

  logic [15:0] lfsr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= 16'hace1;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  // ===========================================================================
  // Watched bytes
  // ===========================================================================

  for (genvar w = 0; w < NUM_WATCH; w++) begin : g_watch
    logic              start;
    logic [ LEN_W-1:0] index;
    logic              armed_q;
    logic [       7:0] value_q;
    logic [PEND_W-1:0] dist_q;
    logic              hdr_q;
    logic              rec_end_q;
    logic              pkt_end_q;
    logic [ AGE_W-1:0] age_q;
    logic              hit;
    logic              beat_end;
    logic [       7:0] seen;
    logic              steady_q;

    logic                 credit_armed_q;
    logic [RESERVE_W-1:0] credit_value_q;
    logic [   OWED_W-1:0] credit_ahead_q;
    logic                 credit_hit;

    // Every watcher takes a different byte: the header, the last byte or a
    // byte chosen by the shift register.
    always_comb begin
      case (w % 3)
        0:       index = rec_hdr_off;
        1:       index = rec_len - 1'b1;
        default: index = LEN_W'((32'(lfsr_q) + 7 * w) % ((rec_len != '0) ? 32'(rec_len) : 1));
      endcase
    end

    assign start    = rec_valid && !armed_q && !credit_armed_q && lfsr_q[w];
    assign hit      = armed_q && beat_valid && dist_q < PEND_W'(beat_count);
    assign beat_end = dist_q == PEND_W'(beat_count) - 1'b1;
    assign seen     = beat_data[8*dist_q[$clog2(BUS_BYTES)-1:0]+:8];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        armed_q <= 1'b0;
        age_q   <= '0;
      end else if (start) begin
        armed_q   <= 1'b1;
        value_q   <= rec_data[8*index+:8];
        dist_q    <= pending_q - taken + PEND_W'(index);
        hdr_q     <= index == rec_hdr_off;
        rec_end_q <= index == rec_len - 1'b1;
        pkt_end_q <= rec_last && index == rec_len - 1'b1;
        age_q     <= AGE_W'(1);
      end else if (hit) begin
        armed_q <= 1'b0;
      end else if (armed_q) begin
        dist_q <= dist_q - taken;
        age_q  <= age_q + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (start) begin
        steady_q <= steady;
      end else if (armed_q || credit_armed_q) begin
        steady_q <= steady_q && steady;
      end
    end

    assign credit_hit = credit_armed_q && returned && credit_ahead_q == '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_armed_q <= 1'b0;
      end else if (start) begin
        credit_armed_q <= 1'b1;
        credit_value_q <= rec_credit;
        credit_ahead_q <= owed_q - OWED_W'(returned);
      end else if (credit_hit) begin
        credit_armed_q <= 1'b0;
      end else if (returned) begin
        credit_ahead_q <= credit_ahead_q - 1'b1;
      end
    end

    // =========================================================================
    // Assertions per watched byte
    // =========================================================================

    a_byte_value :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) hit |-> seen == value_q)
    else $error("packer byte differs from the byte at its input position");

    a_watch_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      armed_q |-> dist_q < pending_q)
    else $error("watched byte lost from the packer");

    a_packet_end :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      hit |-> (beat_end && beat_last) == pkt_end_q)
    else $error("TLAST not exactly on the byte that ends a packet");

    a_flush_cut :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      hit && beat_end && !beat_last && 32'(beat_count) < BUS_BYTES |-> rec_end_q)
    else $error("partial beat cut inside a record");

    a_header_progress :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      armed_q && hdr_q && steady_q |-> 32'(age_q) <= 32'(flush_timeout) + HEADER_SLACK)
    else $error("PRB header byte held past the flush timeout");

    a_credit_value :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      credit_hit |-> credit_return == credit_value_q)
    else $error("credit returned out of record order or with the wrong value");

    a_credit_progress :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      start && steady |=> ##[0:CREDIT_BOUND-1] (credit_hit || !steady_q))
    else $error("record credit not returned in time");
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_no_invented :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    beat_valid |-> PEND_W'(beat_count) <= pending_q)
  else $error("packer wrote more bytes than it was given");

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_tvalid |-> m_axis_tkeep[0] && (m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0)
  else $error("egress TKEEP not contiguous from byte 0");

  a_credit_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) returned |-> owed_q != '0)
  else $error("credit returned with no record owed one");

endmodule
