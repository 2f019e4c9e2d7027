// =============================================================================
// fhc_ru_medium.sv : RU block at its medium size
// =============================================================================

module fhc_ru_medium
  import fhc_ru_pkg::*;
#(
    localparam fhc_ru_cfg_t CFG = FHC_RU_CFG_MEDIUM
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

  fhc_ru_top #(
      .CFG(CFG)
  ) u_ru (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_pkt_tvalid   (s_axis_pkt_tvalid),
      .s_axis_pkt_tready   (s_axis_pkt_tready),
      .s_axis_pkt_tdata    (s_axis_pkt_tdata),
      .s_axis_pkt_tkeep    (s_axis_pkt_tkeep),
      .s_axis_pkt_tlast    (s_axis_pkt_tlast),
      .m_axis_dl_tvalid    (m_axis_dl_tvalid),
      .m_axis_dl_tready    (m_axis_dl_tready),
      .m_axis_dl_tdata     (m_axis_dl_tdata),
      .m_axis_dl_tuser     (m_axis_dl_tuser),
      .m_axis_dl_tlast     (m_axis_dl_tlast),
      .s_axis_uldesc_tvalid(s_axis_uldesc_tvalid),
      .s_axis_uldesc_tready(s_axis_uldesc_tready),
      .s_axis_uldesc_tdata (s_axis_uldesc_tdata),
      .s_axis_src_tvalid   (s_axis_src_tvalid),
      .s_axis_src_tready   (s_axis_src_tready),
      .s_axis_src_tdata    (s_axis_src_tdata),
      .s_axis_src_tuser    (s_axis_src_tuser),
      .s_axis_src_tlast    (s_axis_src_tlast),
      .m_axis_ul_tvalid    (m_axis_ul_tvalid),
      .m_axis_ul_tready    (m_axis_ul_tready),
      .m_axis_ul_tdata     (m_axis_ul_tdata),
      .m_axis_ul_tuser     (m_axis_ul_tuser),
      .m_axis_ul_tlast     (m_axis_ul_tlast),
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
      .irq                 (irq)
  );

endmodule
