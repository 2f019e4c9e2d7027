// =============================================================================
// tb_ru_sys_dl.sv : engine egress feeding the RU block's packet port
// =============================================================================

module tb_ru_sys_dl (
    input logic clk,
    input logic rst_n,      // RU block
    input logic fhc_rst_n,  // engine

    // Engine samples and descriptors
    input  logic                             s_axis_iq_tvalid,
    output logic                             s_axis_iq_tready,
    input  logic [    fhc_pkg::IQ_DATA_W-1:0] s_axis_iq_tdata,
    input  logic [    fhc_pkg::IQ_USER_W-1:0] s_axis_iq_tuser,
    input  logic                             s_axis_iq_tlast,
    input  logic                             s_axis_desc_tvalid,
    output logic                             s_axis_desc_tready,
    input  logic [  fhc_pkg::DESC_DATA_W-1:0] s_axis_desc_tdata,

    // Engine registers
    input  logic                               apb_psel,
    input  logic                               apb_penable,
    input  logic                               apb_pwrite,
    input  logic [    fhc_pkg::APB_ADDR_W-1:0] apb_paddr,
    input  logic [    fhc_pkg::APB_DATA_W-1:0] apb_pwdata,
    input  logic [fhc_pkg::APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [                      2:0] apb_pprot,
    output logic [    fhc_pkg::APB_DATA_W-1:0] apb_prdata,
    output logic                               apb_pready,
    output logic                               apb_pslverr,
    output logic                               fhc_irq,

    // Packets between the blocks, observed only
    output logic                                 pkt_tvalid,
    output logic                                 pkt_tready,
    output logic [fhc_pkg::EGRESS_DATA_W-1:0] pkt_tdata,
    output logic [ fhc_pkg::EGRESS_BYTES-1:0] pkt_tkeep,
    output logic                                 pkt_tlast,

    // RU downlink samples
    output logic                                   m_axis_dl_tvalid,
    input  logic                                   m_axis_dl_tready,
    output logic [fhc_ru_pkg::SAMPLE_DATA_W-1:0] m_axis_dl_tdata,
    output logic [    fhc_ru_pkg::DL_USER_W-1:0] m_axis_dl_tuser,
    output logic                                   m_axis_dl_tlast,

    // RU registers
    input  logic                                  ru_apb_psel,
    input  logic                                  ru_apb_penable,
    input  logic                                  ru_apb_pwrite,
    input  logic [    fhc_ru_pkg::APB_ADDR_W-1:0] ru_apb_paddr,
    input  logic [    fhc_ru_pkg::APB_DATA_W-1:0] ru_apb_pwdata,
    input  logic [fhc_ru_pkg::APB_DATA_W/8-1:0] ru_apb_pstrb,
    input  logic [                         2:0] ru_apb_pprot,
    output logic [    fhc_ru_pkg::APB_DATA_W-1:0] ru_apb_prdata,
    output logic                                  ru_apb_pready,
    output logic                                  ru_apb_pslverr,
    output logic                                  irq
);

  localparam fhc_ru_pkg::fhc_ru_cfg_t RU_CFG = fhc_ru_pkg::FHC_RU_CFG_DEFAULT;

  // ===========================================================================
  // Engine
  // ===========================================================================

  fhc_top u_engine (
      .clk                 (clk),
      .rst_n               (fhc_rst_n),
      .s_axis_iq_tvalid    (s_axis_iq_tvalid),
      .s_axis_iq_tready    (s_axis_iq_tready),
      .s_axis_iq_tdata     (s_axis_iq_tdata),
      .s_axis_iq_tuser     (s_axis_iq_tuser),
      .s_axis_iq_tlast     (s_axis_iq_tlast),
      .s_axis_desc_tvalid  (s_axis_desc_tvalid),
      .s_axis_desc_tready  (s_axis_desc_tready),
      .s_axis_desc_tdata   (s_axis_desc_tdata),
      .m_axis_egress_tvalid(pkt_tvalid),
      .m_axis_egress_tready(pkt_tready),
      .m_axis_egress_tdata (pkt_tdata),
      .m_axis_egress_tkeep (pkt_tkeep),
      .m_axis_egress_tlast (pkt_tlast),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .irq                 (fhc_irq)
  );

  // ===========================================================================
  // RU block, uplink idle
  // ===========================================================================

  logic [RU_CFG.sources-1:0] src_tready;
  logic                      uldesc_tready;
  logic                      ul_tvalid;
  logic [fhc_ru_pkg::SAMPLE_DATA_W-1:0] ul_tdata;
  logic [fhc_ru_pkg::UL_USER_W-1:0]     ul_tuser;
  logic                                 ul_tlast;

  fhc_ru_top #(
      .CFG(RU_CFG)
  ) u_ru (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_pkt_tvalid   (pkt_tvalid),
      .s_axis_pkt_tready   (pkt_tready),
      .s_axis_pkt_tdata    (pkt_tdata),
      .s_axis_pkt_tkeep    (pkt_tkeep),
      .s_axis_pkt_tlast    (pkt_tlast),
      .m_axis_dl_tvalid    (m_axis_dl_tvalid),
      .m_axis_dl_tready    (m_axis_dl_tready),
      .m_axis_dl_tdata     (m_axis_dl_tdata),
      .m_axis_dl_tuser     (m_axis_dl_tuser),
      .m_axis_dl_tlast     (m_axis_dl_tlast),
      .s_axis_uldesc_tvalid(1'b0),
      .s_axis_uldesc_tready(uldesc_tready),
      .s_axis_uldesc_tdata ('0),
      .s_axis_src_tvalid   ('0),
      .s_axis_src_tready   (src_tready),
      .s_axis_src_tdata    ('0),
      .s_axis_src_tuser    ('0),
      .s_axis_src_tlast    ('0),
      .m_axis_ul_tvalid    (ul_tvalid),
      .m_axis_ul_tready    (1'b1),
      .m_axis_ul_tdata     (ul_tdata),
      .m_axis_ul_tuser     (ul_tuser),
      .m_axis_ul_tlast     (ul_tlast),
      .apb_psel            (ru_apb_psel),
      .apb_penable         (ru_apb_penable),
      .apb_pwrite          (ru_apb_pwrite),
      .apb_paddr           (ru_apb_paddr),
      .apb_pwdata          (ru_apb_pwdata),
      .apb_pstrb           (ru_apb_pstrb),
      .apb_pprot           (ru_apb_pprot),
      .apb_prdata          (ru_apb_prdata),
      .apb_pready          (ru_apb_pready),
      .apb_pslverr         (ru_apb_pslverr),
      .irq                 (irq)
  );

endmodule
