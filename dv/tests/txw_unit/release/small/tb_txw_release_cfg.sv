// =============================================================================
// tb_txw_release_cfg.sv : release testbench configuration, short periods
// =============================================================================

package tb_txw_release_cfg;

  import fhc_txw_pkg::*;

  // P = 72,960 cycles, so that waits beyond P/2 fit in a simulation
  // verilog_format: off
  localparam fhc_txw_cfg_t TB_CFG = '{
    sym0_cycles:         20,
    sym_cycles:          16,
    frames_per_second:   4,
    sfn_frames:          16,
    num_classes:         4,
    queue_depth:         64,
    sync_stages:         2,
    enable_reset:        1,
    class_enable_reset:  1,
    pps_delay_reset:     0,
    frame_offset_reset:  0,
    pps_tolerance_reset: 1,
    open_advance_reset:  0,
    close_advance_reset: 0
  };
  // verilog_format: on

endpackage
