// =============================================================================
// tb_ru_ul_align_cfg.sv : aligner testbench configuration, shipped size
// =============================================================================

package tb_ru_ul_align_cfg;

  import fhc_ru_pkg::*;

  localparam fhc_ru_cfg_t CFG = FHC_RU_CFG_DEFAULT;

endpackage
