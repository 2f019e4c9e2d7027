// =============================================================================
// tb_ru_ul_align.sv : source ports and aligner with flat fields
// =============================================================================

module tb_ru_ul_align
  import fhc_ru_pkg::*;
#(
    localparam fhc_ru_cfg_t CFG     = tb_ru_ul_align_cfg::CFG,
    localparam int unsigned SOURCES = CFG.sources
) (
    input logic clk,
    input logic rst_n,

    // Uplink sources
    input  logic [SOURCES-1:0]                    s_axis_src_tvalid,
    output logic [SOURCES-1:0]                    s_axis_src_tready,
    input  logic [SOURCES-1:0][SAMPLE_DATA_W-1:0] s_axis_src_tdata,
    input  logic [SOURCES-1:0][   SRC_USER_W-1:0] s_axis_src_tuser,
    input  logic [SOURCES-1:0]                    s_axis_src_tlast,

    // Uplink descriptors
    input  logic                 s_axis_uldesc_tvalid,
    output logic                 s_axis_uldesc_tready,
    input  logic [UL_DESC_W-1:0] s_axis_uldesc_tdata,

    input logic                ul_enable,
    input logic [WINDOW_W-1:0] window,
    input logic                credit_return,

    // Source heads as the aligner sees them
    output logic [SOURCES-1:0]                    head_valid,
    output logic [SOURCES-1:0]                    head_mark,
    output logic [SOURCES-1:0][ SECTION_ID_W-1:0] head_id,
    output logic [SOURCES-1:0]                    head_last,
    output logic [SOURCES-1:0][SAMPLE_DATA_W-1:0] head_data,
    output logic [SOURCES-1:0]                    pop,
    output logic [SOURCES-1:0]                    port_busy,

    // Issue fields
    output logic                    issue_valid,
    output logic [ MAX_SOURCES-1:0] issue_add,
    output logic [     SHIFT_W-1:0] issue_shift,
    output logic                    issue_mark,
    output logic [       TAG_W-1:0] issue_tag,
    output logic [SECTION_ID_W-1:0] issue_section_id,
    output logic                    issue_fill,
    output logic                    issue_last,

    // Event fields
    output logic                   evt_invalid,
    output logic                   evt_zero_section,
    output logic [MAX_SOURCES-1:0] evt_lost,
    output logic [MAX_SOURCES-1:0] evt_stale,
    output logic [MAX_SOURCES-1:0] evt_unmarked,
    output logic [MAX_SOURCES-1:0] evt_late,
    output logic [MAX_SOURCES-1:0] evt_short,
    output logic [MAX_SOURCES-1:0] evt_long,
    output logic [            2:0] evt_sum_fields,
    output logic                   busy,

    // Configuration as built
    output logic [7:0] cfg_sources,
    output logic [7:0] cfg_fifo_depth,
    output logic [7:0] cfg_desc_depth,
    output logic [7:0] cfg_out_slots,
    output logic [9:0] cfg_prb_limit
);

  ru_src_beat_t [SOURCES-1:0] head;
  ru_ul_issue_t               issue;
  ru_ul_evt_t                 evt;
  logic                       dut_rst_n;

  // Hold the units in reset until the testbench's first reset. The random
  // start state can show a clock edge at time zero with rst_n high.
  logic                       reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_n & reset_seen;

  // ===========================================================================
  // Source ports
  // ===========================================================================

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    fhc_ru_ul_port #(
        .DEPTH (CFG.src_fifo_depth),
        .beat_t(ru_src_beat_t)
    ) u_port (
        .clk       (clk),
        .rst_n     (dut_rst_n),
        .s_tvalid  (s_axis_src_tvalid[source]),
        .s_tready  (s_axis_src_tready[source]),
        .s_tdata   (s_axis_src_tdata[source]),
        .s_tuser   (s_axis_src_tuser[source]),
        .s_tlast   (s_axis_src_tlast[source]),
        .head_valid(head_valid[source]),
        .head      (head[source]),
        .pop       (pop[source]),
        .busy      (port_busy[source])
    );

    assign head_mark[source] = head[source].mark;
    assign head_id[source]   = head[source].section_id;
    assign head_last[source] = head[source].last;
    assign head_data[source] = head[source].data;
  end

  // ===========================================================================
  // Aligner
  // ===========================================================================

  fhc_ru_ul_align #(
      .CFG    (CFG),
      .desc_t (ru_ul_desc_t),
      .issue_t(ru_ul_issue_t)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (dut_rst_n),
      .s_axis_uldesc_tvalid(s_axis_uldesc_tvalid),
      .s_axis_uldesc_tready(s_axis_uldesc_tready),
      .s_axis_uldesc_tdata (s_axis_uldesc_tdata),
      .ul_enable           (ul_enable),
      .window              (window),
      .head_valid          (head_valid),
      .head_mark           (head_mark),
      .head_id             (head_id),
      .head_last           (head_last),
      .pop                 (pop),
      .issue_valid         (issue_valid),
      .issue               (issue),
      .credit_return       (credit_return),
      .evt                 (evt),
      .busy                (busy)
  );

  assign issue_add        = issue.add;
  assign issue_shift      = issue.shift;
  assign issue_mark       = issue.user.mark;
  assign issue_tag        = issue.user.tag;
  assign issue_section_id = issue.user.section_id;
  assign issue_fill       = issue.user.fill;
  assign issue_last       = issue.last;

  assign evt_invalid      = evt.invalid;
  assign evt_zero_section = evt.zero_section;
  assign evt_lost         = evt.lost;
  assign evt_stale        = evt.stale;
  assign evt_unmarked     = evt.unmarked;
  assign evt_late         = evt.late;
  assign evt_short        = evt.short_section;
  assign evt_long         = evt.long_section;
  assign evt_sum_fields   = {evt.section, evt.beat, evt.saturated};

  assign cfg_sources      = 8'(CFG.sources);
  assign cfg_fifo_depth   = 8'(CFG.src_fifo_depth);
  assign cfg_desc_depth   = 8'(CFG.desc_depth);
  assign cfg_out_slots    = 8'(UL_OUT_SLOTS);
  assign cfg_prb_limit    = 10'(CFG.prb_limit);

endmodule
