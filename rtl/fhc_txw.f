rtl/fhc_txw_pkg.sv
rtl/fhc_skid.sv
rtl/fhc_sync.sv
rtl/fhc_ram_1r1w.sv
rtl/fhc_txw_timer.sv
rtl/fhc_txw_intake.sv
rtl/fhc_txw_queue.sv
rtl/fhc_txw_release.sv
rtl/fhc_txw_regs.sv
rtl/fhc_txw_top.sv
