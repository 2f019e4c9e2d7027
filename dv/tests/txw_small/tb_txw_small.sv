// =============================================================================
// tb_txw_small.sv : scheduler top with two classes, depth 8
// =============================================================================

module tb_txw_small
  import fhc_txw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             pps,
    input logic [TAI_W-1:0] tai_seconds,

    input  logic                  s_axis_req_tvalid,
    output logic                  s_axis_req_tready,
    input  logic [REQ_DATA_W-1:0] s_axis_req_tdata,

    output logic                  m_axis_rel_tvalid,
    input  logic                  m_axis_rel_tready,
    output logic [REQ_DATA_W-1:0] m_axis_rel_tdata,
    output logic [REL_USER_W-1:0] m_axis_rel_tuser,

    output logic                  sym_tick,
    output logic                  time_valid,
    output logic [   FRAME_W-1:0] time_frame,
    output logic [SUBFRAME_W-1:0] time_subframe,
    output logic                  time_slot,
    output logic [  SYMBOL_W-1:0] time_symbol,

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
  // Two classes, eight deep
  // ===========================================================================

  localparam fhc_txw_cfg_t CFG_SMALL = '{
    sym0_cycles:         20,
    sym_cycles:          16,
    frames_per_second:   4,
    sfn_frames:          16,
    num_classes:         2,
    queue_depth:         8,
    sync_stages:         FHC_TXW_CFG_DEFAULT.sync_stages,
    enable_reset:        FHC_TXW_CFG_DEFAULT.enable_reset,
    class_enable_reset:  FHC_TXW_CFG_DEFAULT.class_enable_reset,
    pps_delay_reset:     FHC_TXW_CFG_DEFAULT.pps_delay_reset,
    frame_offset_reset:  FHC_TXW_CFG_DEFAULT.frame_offset_reset,
    pps_tolerance_reset: FHC_TXW_CFG_DEFAULT.pps_tolerance_reset,
    open_advance_reset:  FHC_TXW_CFG_DEFAULT.open_advance_reset,
    close_advance_reset: FHC_TXW_CFG_DEFAULT.close_advance_reset
  };

  fhc_txw_top #(.CFG(CFG_SMALL)) dut (.*);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (slot_cycles(CFG_SMALL) != 228 || sfn_period(CFG_SMALL) != 72960) begin : g_cfg_check
    $error("small configuration periods differ from the specification");
  end

endmodule
