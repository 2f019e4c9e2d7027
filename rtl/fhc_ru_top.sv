// =============================================================================
// fhc_ru_top.sv : RU decompressor and uplink combiner top level
// =============================================================================

module fhc_ru_top
  import fhc_ru_pkg::*;
#(
    parameter fhc_ru_cfg_t CFG     = FHC_RU_CFG_DEFAULT,
    parameter type         desc_t  = ru_ul_desc_t,
    parameter type         item_t  = ru_dl_item_t,
    parameter type         prb_t   = ru_dl_prb_t,
    parameter type         beat_t  = ru_src_beat_t,
    parameter type         issue_t = ru_ul_issue_t
) (
    input logic clk,
    input logic rst_n,

    // Packets
    input  logic                  s_axis_pkt_tvalid,
    output logic                  s_axis_pkt_tready,
    input  logic [PKT_DATA_W-1:0] s_axis_pkt_tdata,
    input  logic [ PKT_BYTES-1:0] s_axis_pkt_tkeep,
    input  logic                  s_axis_pkt_tlast,

    // Downlink samples
    output logic                     m_axis_dl_tvalid,
    input  logic                     m_axis_dl_tready,
    output logic [SAMPLE_DATA_W-1:0] m_axis_dl_tdata,
    output logic [    DL_USER_W-1:0] m_axis_dl_tuser,
    output logic                     m_axis_dl_tlast,

    // Uplink descriptors
    input  logic                 s_axis_uldesc_tvalid,
    output logic                 s_axis_uldesc_tready,
    input  logic [UL_DESC_W-1:0] s_axis_uldesc_tdata,

    // Uplink sources
    input  logic [CFG.sources-1:0]                    s_axis_src_tvalid,
    output logic [CFG.sources-1:0]                    s_axis_src_tready,
    input  logic [CFG.sources-1:0][SAMPLE_DATA_W-1:0] s_axis_src_tdata,
    input  logic [CFG.sources-1:0][   SRC_USER_W-1:0] s_axis_src_tuser,
    input  logic [CFG.sources-1:0]                    s_axis_src_tlast,

    // Uplink samples
    output logic                     m_axis_ul_tvalid,
    input  logic                     m_axis_ul_tready,
    output logic [SAMPLE_DATA_W-1:0] m_axis_ul_tdata,
    output logic [    UL_USER_W-1:0] m_axis_ul_tuser,
    output logic                     m_axis_ul_tlast,

    // Configuration and status
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    output logic irq
);

  localparam int unsigned SOURCES = CFG.sources;

  // ===========================================================================
  // Inter-unit nets
  // ===========================================================================

  ru_ctrl_t                                        ctrl;

  logic                                            item_valid;
  item_t                                           item;
  logic                                            prb_valid;
  prb_t                                            prb;
  logic                                            dl_credit;
  ru_dl_evt_t                                      unpack_evt;
  ru_dl_evt_t                                      expand_evt;
  ru_dl_evt_t                                      dl_out_evt;
  ru_dl_evt_t                                      dl_evt;
  logic                                            unpack_busy;
  logic                                            expand_busy;
  logic                                            dl_out_busy;

  logic       [SOURCES-1:0]                        head_valid;
  beat_t      [SOURCES-1:0]                        head;
  logic       [SOURCES-1:0]                        pop;
  logic       [SOURCES-1:0]                        port_busy;
  logic       [SOURCES-1:0]                        head_mark;
  logic       [SOURCES-1:0][     SECTION_ID_W-1:0] head_id;
  logic       [SOURCES-1:0]                        head_last;
  logic       [SOURCES-1:0][    SAMPLE_DATA_W-1:0] head_data;

  logic                                            issue_valid;
  issue_t                                          issue;
  logic                                            ul_credit;
  ru_ul_evt_t                                      align_evt;
  ru_ul_evt_t                                      sum_evt;
  ru_ul_evt_t                                      ul_evt;
  logic                                            align_busy;
  logic                                            sum_busy;

  logic                                            dl_idle;
  logic                                            ul_idle;

  // Each unit drives only its own event fields and holds the others at zero
  assign dl_evt  = unpack_evt | expand_evt | dl_out_evt;
  assign ul_evt  = align_evt | sum_evt;
  assign dl_idle = !(unpack_busy || expand_busy || dl_out_busy);
  assign ul_idle = !(|port_busy || align_busy || sum_busy);

  // ===========================================================================
  // Downlink
  // ===========================================================================

  fhc_ru_unpack #(
      .CFG   (CFG),
      .item_t(item_t)
  ) u_unpack (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_pkt_tvalid(s_axis_pkt_tvalid),
      .s_axis_pkt_tready(s_axis_pkt_tready),
      .s_axis_pkt_tdata (s_axis_pkt_tdata),
      .s_axis_pkt_tkeep (s_axis_pkt_tkeep),
      .s_axis_pkt_tlast (s_axis_pkt_tlast),
      .dl_enable        (ctrl.dl_enable),
      .item_valid       (item_valid),
      .item             (item),
      .credit_return    (dl_credit),
      .evt              (unpack_evt),
      .busy             (unpack_busy)
  );

  fhc_ru_expand #(
      .item_t(item_t),
      .prb_t (prb_t)
  ) u_expand (
      .clk       (clk),
      .rst_n     (rst_n),
      .item_valid(item_valid),
      .item      (item),
      .prb_valid (prb_valid),
      .prb       (prb),
      .evt       (expand_evt),
      .busy      (expand_busy)
  );

  fhc_ru_dl_out #(
      .prb_t(prb_t)
  ) u_dl_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .prb_valid       (prb_valid),
      .prb             (prb),
      .m_axis_dl_tvalid(m_axis_dl_tvalid),
      .m_axis_dl_tready(m_axis_dl_tready),
      .m_axis_dl_tdata (m_axis_dl_tdata),
      .m_axis_dl_tuser (m_axis_dl_tuser),
      .m_axis_dl_tlast (m_axis_dl_tlast),
      .credit_return   (dl_credit),
      .evt             (dl_out_evt),
      .busy            (dl_out_busy)
  );

  // ===========================================================================
  // Uplink source ports
  // ===========================================================================

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    fhc_ru_ul_port #(
        .DEPTH (CFG.src_fifo_depth),
        .beat_t(beat_t)
    ) u_port (
        .clk       (clk),
        .rst_n     (rst_n),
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
  // Uplink aligner and sum
  // ===========================================================================

  fhc_ru_ul_align #(
      .CFG    (CFG),
      .desc_t (desc_t),
      .issue_t(issue_t)
  ) u_align (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_uldesc_tvalid(s_axis_uldesc_tvalid),
      .s_axis_uldesc_tready(s_axis_uldesc_tready),
      .s_axis_uldesc_tdata (s_axis_uldesc_tdata),
      .ul_enable           (ctrl.ul_enable),
      .window              (ctrl.window),
      .head_valid          (head_valid),
      .head_mark           (head_mark),
      .head_id             (head_id),
      .head_last           (head_last),
      .pop                 (pop),
      .issue_valid         (issue_valid),
      .issue               (issue),
      .credit_return       (ul_credit),
      .evt                 (align_evt),
      .busy                (align_busy)
  );

  fhc_ru_ul_sum #(
      .CFG    (CFG),
      .issue_t(issue_t)
  ) u_sum (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_valid     (issue_valid),
      .issue           (issue),
      .head_data       (head_data),
      .m_axis_ul_tvalid(m_axis_ul_tvalid),
      .m_axis_ul_tready(m_axis_ul_tready),
      .m_axis_ul_tdata (m_axis_ul_tdata),
      .m_axis_ul_tuser (m_axis_ul_tuser),
      .m_axis_ul_tlast (m_axis_ul_tlast),
      .credit_return   (ul_credit),
      .evt             (sum_evt),
      .busy            (sum_busy)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  fhc_ru_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .ctrl       (ctrl),
      .dl_evt     (dl_evt),
      .ul_evt     (ul_evt),
      .dl_idle    (dl_idle),
      .ul_idle    (ul_idle),
      .irq        (irq)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (CFG.sources >= 2 && CFG.sources <= MAX_SOURCES)
    else $fatal(1, "sources must be 2 to 4");
    assert (CFG.src_fifo_depth >= 8 && CFG.src_fifo_depth <= 128
            && (CFG.src_fifo_depth & (CFG.src_fifo_depth - 1)) == 0)
    else $fatal(1, "source FIFO depth must be a power of two, 8 to 128");
    assert (CFG.desc_depth >= 2 && CFG.desc_depth <= 15)
    else $fatal(1, "descriptor queue depth must be 2 to 15");
    assert (CFG.counter_w >= 2 && CFG.counter_w <= 32)
    else $fatal(1, "counter width must be 2 to 32");
    assert (CFG.window_reset >= 1 && CFG.window_reset <= 65535)
    else $fatal(1, "window reset value must be 1 to 65535");
  end

  // verilator lint_off SYNCASYNCNET
  a_dl_tvalid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_dl_tvalid)
  else $error("downlink TVALID high in reset");

  a_ul_tvalid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_ul_tvalid)
  else $error("uplink TVALID high in reset");

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |->
    !s_axis_pkt_tready && !s_axis_uldesc_tready && s_axis_src_tready == '0)
  else $error("TREADY high in reset");

  a_dl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_dl_tvalid && !m_axis_dl_tready |=>
      m_axis_dl_tvalid && $stable(m_axis_dl_tdata) && $stable(m_axis_dl_tuser)
      && $stable(m_axis_dl_tlast))
  else $error("downlink beat changed while held");

  a_ul_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_ul_tvalid && !m_axis_ul_tready |=>
      m_axis_ul_tvalid && $stable(m_axis_ul_tdata) && $stable(m_axis_ul_tuser)
      && $stable(m_axis_ul_tlast))
  else $error("uplink beat changed while held");

  a_pop_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) (pop & ~head_valid) == '0)
  else $error("pop of a source without a head beat");
`endif

endmodule
