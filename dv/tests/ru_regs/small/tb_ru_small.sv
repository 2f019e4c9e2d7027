// =============================================================================
// tb_ru_small.sv : RU block at its test size
// =============================================================================

module tb_ru_small
  import fhc_ru_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  s_axis_pkt_tvalid,
    output logic                  s_axis_pkt_tready,
    input  logic [PKT_DATA_W-1:0] s_axis_pkt_tdata,
    input  logic [ PKT_BYTES-1:0] s_axis_pkt_tkeep,
    input  logic                  s_axis_pkt_tlast,

    output logic                     m_axis_dl_tvalid,
    input  logic                     m_axis_dl_tready,
    output logic [SAMPLE_DATA_W-1:0] m_axis_dl_tdata,
    output logic [    DL_USER_W-1:0] m_axis_dl_tuser,
    output logic                     m_axis_dl_tlast,

    input  logic                 s_axis_uldesc_tvalid,
    output logic                 s_axis_uldesc_tready,
    input  logic [UL_DESC_W-1:0] s_axis_uldesc_tdata,

    input  logic [              1:0] s_axis_src_tvalid,
    output logic [              1:0] s_axis_src_tready,
    input  logic [2*SAMPLE_DATA_W-1:0] s_axis_src_tdata,
    input  logic [   2*SRC_USER_W-1:0] s_axis_src_tuser,
    input  logic [              1:0] s_axis_src_tlast,

    output logic                     m_axis_ul_tvalid,
    input  logic                     m_axis_ul_tready,
    output logic [SAMPLE_DATA_W-1:0] m_axis_ul_tdata,
    output logic [    UL_USER_W-1:0] m_axis_ul_tuser,
    output logic                     m_axis_ul_tlast,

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

  // The source ports are flat here, so they are connected by name
  fhc_ru_top #(
      .CFG(FHC_RU_CFG_SMALL)
  ) dut (
      .s_axis_src_tdata(s_axis_src_tdata),
      .s_axis_src_tuser(s_axis_src_tuser),
      .*
  );

endmodule
