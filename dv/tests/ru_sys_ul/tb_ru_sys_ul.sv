// =============================================================================
// tb_ru_sys_ul.sv : RU uplink output feeding the engine's sample port
// =============================================================================

module tb_ru_sys_ul (
    input logic clk,
    input logic rst_n,      // RU block
    input logic fhc_rst_n,  // engine

    // RU uplink descriptors and sources
    input  logic                                s_axis_uldesc_tvalid,
    output logic                                s_axis_uldesc_tready,
    input  logic [      fhc_ru_pkg::UL_DESC_W-1:0] s_axis_uldesc_tdata,

    input  logic [ fhc_ru_pkg::MAX_SOURCES-1:0] s_axis_src_tvalid,
    output logic [ fhc_ru_pkg::MAX_SOURCES-1:0] s_axis_src_tready,
    input  logic [ fhc_ru_pkg::MAX_SOURCES-1:0][fhc_ru_pkg::SAMPLE_DATA_W-1:0] s_axis_src_tdata,
    input  logic [ fhc_ru_pkg::MAX_SOURCES-1:0][   fhc_ru_pkg::SRC_USER_W-1:0] s_axis_src_tuser,
    input  logic [ fhc_ru_pkg::MAX_SOURCES-1:0] s_axis_src_tlast,

    // Uplink samples between the blocks, observed
    output logic                                 ul_tvalid,
    output logic                                 ul_tready,
    output logic [fhc_ru_pkg::SAMPLE_DATA_W-1:0] ul_tdata,
    output logic [    fhc_ru_pkg::UL_USER_W-1:0] ul_tuser,
    output logic                                 ul_tlast,

    // RU registers
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // Engine descriptors and egress
    input  logic                             s_axis_desc_tvalid,
    output logic                             s_axis_desc_tready,
    input  logic [fhc_pkg::DESC_DATA_W-1:0]  s_axis_desc_tdata,

    output logic                               m_axis_egress_tvalid,
    input  logic                               m_axis_egress_tready,
    output logic [fhc_pkg::EGRESS_DATA_W-1:0]  m_axis_egress_tdata,
    output logic [ fhc_pkg::EGRESS_BYTES-1:0]  m_axis_egress_tkeep,
    output logic                               m_axis_egress_tlast,

    // Engine registers
    input  logic        fhc_apb_psel,
    input  logic        fhc_apb_penable,
    input  logic        fhc_apb_pwrite,
    input  logic [11:0] fhc_apb_paddr,
    input  logic [31:0] fhc_apb_pwdata,
    input  logic [ 3:0] fhc_apb_pstrb,
    input  logic [ 2:0] fhc_apb_pprot,
    output logic [31:0] fhc_apb_prdata,
    output logic        fhc_apb_pready,
    output logic        fhc_apb_pslverr,

    output logic irq,
    output logic fhc_irq
);

  // ===========================================================================
  // RU block, downlink idle
  // ===========================================================================

  logic                                 dl_tvalid;
  logic [fhc_ru_pkg::SAMPLE_DATA_W-1:0] dl_tdata;
  logic [    fhc_ru_pkg::DL_USER_W-1:0] dl_tuser;
  logic                                 dl_tlast;
  logic                                 pkt_tready;

  fhc_ru_top ru (
      .clk,
      .rst_n,
      .s_axis_pkt_tvalid   (1'b0),
      .s_axis_pkt_tready   (pkt_tready),
      .s_axis_pkt_tdata    ('0),
      .s_axis_pkt_tkeep    ('0),
      .s_axis_pkt_tlast    (1'b0),
      .m_axis_dl_tvalid    (dl_tvalid),
      .m_axis_dl_tready    (1'b1),
      .m_axis_dl_tdata     (dl_tdata),
      .m_axis_dl_tuser     (dl_tuser),
      .m_axis_dl_tlast     (dl_tlast),
      .s_axis_uldesc_tvalid,
      .s_axis_uldesc_tready,
      .s_axis_uldesc_tdata,
      .s_axis_src_tvalid,
      .s_axis_src_tready,
      .s_axis_src_tdata,
      .s_axis_src_tuser,
      .s_axis_src_tlast,
      .m_axis_ul_tvalid    (ul_tvalid),
      .m_axis_ul_tready    (ul_tready),
      .m_axis_ul_tdata     (ul_tdata),
      .m_axis_ul_tuser     (ul_tuser),
      .m_axis_ul_tlast     (ul_tlast),
      .apb_psel,
      .apb_penable,
      .apb_pwrite,
      .apb_paddr,
      .apb_pwdata,
      .apb_pstrb,
      .apb_pprot,
      .apb_prdata,
      .apb_pready,
      .apb_pslverr,
      .irq
  );

  // ===========================================================================
  // Engine on the uplink samples
  // ===========================================================================

  fhc_top engine (
      .clk,
      .rst_n               (fhc_rst_n),
      .s_axis_iq_tvalid    (ul_tvalid),
      .s_axis_iq_tready    (ul_tready),
      .s_axis_iq_tdata     (ul_tdata),
      .s_axis_iq_tuser     (ul_tuser[fhc_pkg::IQ_USER_W-1:0]),
      .s_axis_iq_tlast     (ul_tlast),
      .s_axis_desc_tvalid,
      .s_axis_desc_tready,
      .s_axis_desc_tdata,
      .m_axis_egress_tvalid,
      .m_axis_egress_tready,
      .m_axis_egress_tdata,
      .m_axis_egress_tkeep,
      .m_axis_egress_tlast,
      .apb_psel            (fhc_apb_psel),
      .apb_penable         (fhc_apb_penable),
      .apb_pwrite          (fhc_apb_pwrite),
      .apb_paddr           (fhc_apb_paddr),
      .apb_pwdata          (fhc_apb_pwdata),
      .apb_pstrb           (fhc_apb_pstrb),
      .apb_pprot           (fhc_apb_pprot),
      .apb_prdata          (fhc_apb_prdata),
      .apb_pready          (fhc_apb_pready),
      .apb_pslverr         (fhc_apb_pslverr),
      .irq                 (fhc_irq)
  );

endmodule
