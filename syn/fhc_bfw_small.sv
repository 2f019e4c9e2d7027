// =============================================================================
// fhc_bfw_small.sv : applicator layout top at eight antennas
// =============================================================================

module fhc_bfw_small
  import fhc_bfw_pkg::*;
#(
    localparam fhc_bfw_cfg_t CFG = FHC_BFW_CFG_SMALL
) (
    input logic clk,
    input logic rst_n,

    // Section descriptors
    input  logic                   s_axis_desc_tvalid,
    output logic                   s_axis_desc_tready,
    input  logic [DESC_DATA_W-1:0] s_axis_desc_tdata,

    // Layer samples
    input  logic                     s_axis_iq_tvalid,
    output logic                     s_axis_iq_tready,
    input  logic [SAMPLE_DATA_W-1:0] s_axis_iq_tdata,
    input  logic [SAMPLE_USER_W-1:0] s_axis_iq_tuser,
    input  logic                     s_axis_iq_tlast,

    // Beam weights
    input  logic                     s_axis_bfw_tvalid,
    output logic                     s_axis_bfw_tready,
    input  logic [WEIGHT_DATA_W-1:0] s_axis_bfw_tdata,
    input  logic [WEIGHT_USER_W-1:0] s_axis_bfw_tuser,
    input  logic                     s_axis_bfw_tlast,

    // Antenna samples
    output logic                           m_axis_out_tvalid,
    input  logic                           m_axis_out_tready,
    output logic [CFG.antennas*CPLX_W-1:0] m_axis_out_tdata,
    output logic [         OUT_USER_W-1:0] m_axis_out_tuser,
    output logic                           m_axis_out_tlast,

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

  fhc_bfw_top #(
      .CFG(CFG)
  ) u_bfw (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_desc_tvalid(s_axis_desc_tvalid),
      .s_axis_desc_tready(s_axis_desc_tready),
      .s_axis_desc_tdata (s_axis_desc_tdata),
      .s_axis_iq_tvalid  (s_axis_iq_tvalid),
      .s_axis_iq_tready  (s_axis_iq_tready),
      .s_axis_iq_tdata   (s_axis_iq_tdata),
      .s_axis_iq_tuser   (s_axis_iq_tuser),
      .s_axis_iq_tlast   (s_axis_iq_tlast),
      .s_axis_bfw_tvalid (s_axis_bfw_tvalid),
      .s_axis_bfw_tready (s_axis_bfw_tready),
      .s_axis_bfw_tdata  (s_axis_bfw_tdata),
      .s_axis_bfw_tuser  (s_axis_bfw_tuser),
      .s_axis_bfw_tlast  (s_axis_bfw_tlast),
      .m_axis_out_tvalid (m_axis_out_tvalid),
      .m_axis_out_tready (m_axis_out_tready),
      .m_axis_out_tdata  (m_axis_out_tdata),
      .m_axis_out_tuser  (m_axis_out_tuser),
      .m_axis_out_tlast  (m_axis_out_tlast),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq)
  );

endmodule
