// =============================================================================
// tb_packer.sv : packer core and egress FIFO testbench wrapper
// =============================================================================

module tb_packer
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG = FHC_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic                          rec_valid,
    input logic [8*MAX_RECORD_BYTES-1:0] rec_data,
    input logic [      RECORD_LEN_W-1:0] rec_len,
    input logic [      RECORD_LEN_W-1:0] rec_hdr_off,
    input logic                          rec_last,
    input logic [         RESERVE_W-1:0] rec_credit,
    input logic [         TIMEOUT_W-1:0] flush_timeout,
    input logic [        RESERVED_W-1:0] reserved_beats,

    output logic                     beat_valid,
    output logic [EGRESS_DATA_W-1:0] beat_data,
    output logic [ KEEP_COUNT_W-1:0] beat_count,
    output logic                     beat_last,
    output logic                     beat_flush,
    output logic [ FIFO_LEVEL_W-1:0] fifo_level,
    output logic [    RESERVE_W-1:0] credit_return,
    output logic                     busy,

    output logic                     m_axis_tvalid,
    input  logic                     m_axis_tready,
    output logic [EGRESS_DATA_W-1:0] m_axis_tdata,
    output logic [ EGRESS_BYTES-1:0] m_axis_tkeep,
    output logic                     m_axis_tlast
);

  localparam int unsigned ROOM_W = RESERVED_W + 2;

  logic flush_allow;
  logic packer_busy;
  logic fifo_busy;

  // Same admission margin as the unit top
  assign flush_allow = ROOM_W'(fifo_level) + ROOM_W'(reserved_beats) + ROOM_W'(4)
                       <= ROOM_W'(CFG.egress_fifo_depth);

  fhc_packer_core #(
      .CFG(CFG)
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
      .CFG(CFG)
  ) u_egress_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (beat_valid),
      .wr_data      (beat_data),
      .wr_count     (beat_count),
      .wr_last      (beat_last),
      .level        (fifo_level),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .busy         (fifo_busy)
  );

  assign busy = packer_busy | fifo_busy;

  // ===========================================================================
  // Checker
  // ===========================================================================

  fhc_packer_sva #(
      .CFG(CFG)
  ) u_packer_sva (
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
      .beat_valid   (beat_valid),
      .beat_data    (beat_data),
      .beat_count   (beat_count),
      .beat_last    (beat_last),
      .credit_return(credit_return),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tkeep (m_axis_tkeep)
  );

endmodule
