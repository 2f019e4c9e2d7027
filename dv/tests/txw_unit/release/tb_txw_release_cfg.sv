// =============================================================================
// tb_txw_release_cfg.sv : release testbench configuration, mission periods
// =============================================================================

package tb_txw_release_cfg;

  import fhc_txw_pkg::*;

  localparam fhc_txw_cfg_t TB_CFG = FHC_TXW_CFG_DEFAULT;

endpackage
