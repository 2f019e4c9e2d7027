// =============================================================================
// tb_bfw_beam_limit.sv : applicator top with 40 beams
// =============================================================================

module tb_bfw_beam_limit
  import fhc_bfw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   s_axis_desc_tvalid,
    output logic                   s_axis_desc_tready,
    input  logic [DESC_DATA_W-1:0] s_axis_desc_tdata,

    input  logic                     s_axis_iq_tvalid,
    output logic                     s_axis_iq_tready,
    input  logic [SAMPLE_DATA_W-1:0] s_axis_iq_tdata,
    input  logic [SAMPLE_USER_W-1:0] s_axis_iq_tuser,
    input  logic                     s_axis_iq_tlast,

    input  logic                     s_axis_bfw_tvalid,
    output logic                     s_axis_bfw_tready,
    input  logic [WEIGHT_DATA_W-1:0] s_axis_bfw_tdata,
    input  logic [WEIGHT_USER_W-1:0] s_axis_bfw_tuser,
    input  logic                     s_axis_bfw_tlast,

    output logic                                           m_axis_out_tvalid,
    input  logic                                           m_axis_out_tready,
    output logic [FHC_BFW_CFG_DEFAULT.antennas*CPLX_W-1:0] m_axis_out_tdata,
    output logic [                         OUT_USER_W-1:0] m_axis_out_tuser,
    output logic                                           m_axis_out_tlast,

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

  // ===========================================================================
  // Default size, beam count below the beam field range
  // ===========================================================================

  localparam fhc_bfw_cfg_t CFG_LIMIT = '{
      antennas: FHC_BFW_CFG_DEFAULT.antennas,
      max_layers: FHC_BFW_CFG_DEFAULT.max_layers,
      beams: 40,
      prb_limit: FHC_BFW_CFG_DEFAULT.prb_limit,
      desc_depth: FHC_BFW_CFG_DEFAULT.desc_depth,
      counter_w: FHC_BFW_CFG_DEFAULT.counter_w,
      enable_reset: FHC_BFW_CFG_DEFAULT.enable_reset
  };

  fhc_bfw_top #(.CFG(CFG_LIMIT)) dut (.*);

endmodule
