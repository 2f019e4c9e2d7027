// =============================================================================
// tb_ru_unpack.sv : downlink unpack wrapper with flat item and event fields
// =============================================================================

module tb_ru_unpack
  import fhc_ru_pkg::*;
#(
    localparam fhc_ru_cfg_t CFG       = FHC_RU_CFG_DEFAULT,
    localparam int unsigned PAYLOAD_W = 8 * MAX_PAYLOAD_BYTES
) (
    input logic clk,
    input logic rst_n,

    // Packets
    input  logic                  s_axis_pkt_tvalid,
    output logic                  s_axis_pkt_tready,
    input  logic [PKT_DATA_W-1:0] s_axis_pkt_tdata,
    input  logic [ PKT_BYTES-1:0] s_axis_pkt_tkeep,
    input  logic                  s_axis_pkt_tlast,

    input logic dl_enable,

    // Item fields
    output logic                 item_valid,
    output logic                 item_fill,
    output logic [ METHOD_W-1:0] item_method,
    output logic [  PARAM_W-1:0] item_param,
    output logic [PAYLOAD_W-1:0] item_payload,
    output logic [   STEP_W-1:0] item_step,
    output logic [ STREAM_W-1:0] item_stream,
    output logic [    PRB_W-1:0] item_prb,
    output logic [    SEQ_W-1:0] item_seq,
    output logic                 item_first,
    output logic                 item_last,

    input logic credit_return,

    // Event fields
    output logic                evt_section,
    output logic                evt_prb,
    output logic [METHOD_W-1:0] evt_method,
    output logic                evt_fill,
    output logic                evt_bad_header,
    output logic                evt_bad_record,
    output logic                evt_short_packet,
    output logic                evt_long_packet,
    output logic                evt_tkeep,
    output logic                evt_seq_gap,
    output logic                evt_saturated,
    output logic                evt_any,

    output logic busy,

    // Sizes from the package
    output logic [7:0] credit_slots,
    output logic [7:0] window_bytes,

    // Cutter mode, read only to count the cases that the tests reach
    output logic [1:0] probe_mode,
    output logic       probe_filling
);

  ru_dl_item_t item;
  ru_dl_evt_t  evt;
  logic        dut_rst_n;

  // Hold the unit in reset until the testbench's first reset. The random
  // start state can show a clock edge at time zero with rst_n high.
  logic        reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_n & reset_seen;

  fhc_ru_unpack #(
      .CFG   (CFG),
      .item_t(ru_dl_item_t)
  ) u_dut (
      .clk              (clk),
      .rst_n            (dut_rst_n),
      .s_axis_pkt_tvalid(s_axis_pkt_tvalid),
      .s_axis_pkt_tready(s_axis_pkt_tready),
      .s_axis_pkt_tdata (s_axis_pkt_tdata),
      .s_axis_pkt_tkeep (s_axis_pkt_tkeep),
      .s_axis_pkt_tlast (s_axis_pkt_tlast),
      .dl_enable        (dl_enable),
      .item_valid       (item_valid),
      .item             (item),
      .credit_return    (credit_return),
      .evt              (evt),
      .busy             (busy)
  );

  assign item_fill        = item.fill;
  assign item_method      = item.method;
  assign item_param       = item.param;
  assign item_payload     = item.payload;
  assign item_step        = item.step;
  assign item_stream      = item.stream;
  assign item_prb         = item.prb;
  assign item_seq         = item.seq;
  assign item_first       = item.first;
  assign item_last        = item.last;

  assign evt_section      = evt.section;
  assign evt_prb          = evt.prb;
  assign evt_method       = evt.method;
  assign evt_fill         = evt.fill;
  assign evt_bad_header   = evt.bad_header;
  assign evt_bad_record   = evt.bad_record;
  assign evt_short_packet = evt.short_packet;
  assign evt_long_packet  = evt.long_packet;
  assign evt_tkeep        = evt.tkeep;
  assign evt_seq_gap      = evt.seq_gap;
  assign evt_saturated    = evt.saturated;
  assign evt_any          = |evt;

  assign credit_slots     = 8'(DL_PRB_SLOTS);
  assign window_bytes     = 8'(WINDOW_BYTES);
  assign probe_mode       = u_dut.mode_q;
  assign probe_filling    = u_dut.filling_q;

endmodule
