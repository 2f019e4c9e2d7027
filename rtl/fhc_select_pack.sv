// =============================================================================
// fhc_select_pack.sv : selector, bit packer and egress
// =============================================================================

module fhc_select_pack
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG     = FHC_CFG_DEFAULT,
    parameter type      bfp_t   = fhc_bfp_beat_t,
    parameter type      mulaw_t = fhc_mulaw_beat_t,
    parameter type      mod_t   = fhc_mod_beat_t,
    parameter type      res_t   = fhc_check_res_t
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Encoder beats and check result
    input logic   enc_valid,
    input bfp_t   bfp_beat,
    input mulaw_t mulaw_beat,
    input mod_t   mod_beat,
    input logic   res_valid,
    input res_t   res,

    // Control and flow control
    input  logic [   TIMEOUT_W-1:0] flush_timeout,
    input  logic [  RESERVED_W-1:0] reserved_beats,
    output logic [FIFO_LEVEL_W-1:0] fifo_level,
    output logic [   RESERVE_W-1:0] credit_return,

    output fhc_stat_evt_t stat_evt,

    // Egress
    output logic                     m_axis_egress_tvalid,
    input  logic                     m_axis_egress_tready,
    output logic [EGRESS_DATA_W-1:0] m_axis_egress_tdata,
    output logic [ EGRESS_BYTES-1:0] m_axis_egress_tkeep,
    output logic                     m_axis_egress_tlast,

    output logic busy
);

  // ===========================================================================
  // Nets
  // ===========================================================================

  // A flush beat holds no reservation. The margin covers the largest
  // reservation the ingress can admit in the same cycle plus the flush beat.
  localparam int unsigned FLUSH_MARGIN = 4;
  localparam int unsigned ROOM_W = RESERVED_W + 2;

  logic                          rec_valid;
  logic [8*MAX_RECORD_BYTES-1:0] rec_data;
  logic [      RECORD_LEN_W-1:0] rec_len;
  logic [      RECORD_LEN_W-1:0] rec_hdr_off;
  logic                          rec_last;
  logic [         RESERVE_W-1:0] rec_credit;

  logic                          beat_valid;
  logic [     EGRESS_DATA_W-1:0] beat_data;
  logic [      KEEP_COUNT_W-1:0] beat_count;
  logic                          beat_last;
  logic                          beat_flush;

  logic                          flush_allow;
  logic                          selector_busy;
  logic                          packer_busy;
  logic                          fifo_busy;

  // ===========================================================================
  // Selection and record assembly
  // ===========================================================================

  fhc_selector #(
      .CFG    (CFG),
      .bfp_t  (bfp_t),
      .mulaw_t(mulaw_t),
      .mod_t  (mod_t),
      .res_t  (res_t)
  ) u_selector (
      .clk        (clk),
      .rst_n      (rst_n),
      .enc_valid  (enc_valid),
      .bfp_beat   (bfp_beat),
      .mulaw_beat (mulaw_beat),
      .mod_beat   (mod_beat),
      .res_valid  (res_valid),
      .res        (res),
      .rec_valid  (rec_valid),
      .rec_data   (rec_data),
      .rec_len    (rec_len),
      .rec_hdr_off(rec_hdr_off),
      .rec_last   (rec_last),
      .rec_credit (rec_credit),
      .stat_evt   (stat_evt),
      .busy       (selector_busy)
  );

  // ===========================================================================
  // Byte packer
  // ===========================================================================

  assign flush_allow = ROOM_W'(fifo_level) + ROOM_W'(reserved_beats) + ROOM_W'(FLUSH_MARGIN)
                       <= ROOM_W'(CFG.egress_fifo_depth);

  fhc_packer_core #(
      .CFG          (CFG),
      .BUS_BYTES    (EGRESS_BYTES),
      .MAX_REC_BYTES(MAX_RECORD_BYTES),
      .LEN_W        (RECORD_LEN_W),
      .COUNT_W      (KEEP_COUNT_W),
      .CREDIT_W     (RESERVE_W),
      .TIMER_W      (TIMEOUT_W)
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

  // ===========================================================================
  // Egress FIFO and output register
  // ===========================================================================

  fhc_egress_fifo #(
      .CFG      (CFG),
      .BUS_BYTES(EGRESS_BYTES),
      .COUNT_W  (KEEP_COUNT_W),
      .LEVEL_W  (FIFO_LEVEL_W)
  ) u_egress_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (beat_valid),
      .wr_data      (beat_data),
      .wr_count     (beat_count),
      .wr_last      (beat_last),
      .level        (fifo_level),
      .m_axis_tvalid(m_axis_egress_tvalid),
      .m_axis_tready(m_axis_egress_tready),
      .m_axis_tdata (m_axis_egress_tdata),
      .m_axis_tkeep (m_axis_egress_tkeep),
      .m_axis_tlast (m_axis_egress_tlast),
      .busy         (fifo_busy)
  );

  assign busy = selector_busy | packer_busy | fifo_busy;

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

  a_flush_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    beat_valid && beat_flush |-> 32'(fifo_level) < CFG.egress_fifo_depth)
  else $error("flush beat with no FIFO entry free");

  a_credit_covered :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    credit_return != '0 |-> 32'(reserved_beats) >= 32'(credit_return))
  else $error("credit returned beyond the beats reserved");
`endif

endmodule
