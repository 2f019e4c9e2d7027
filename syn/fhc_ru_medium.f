rtl/fhc_ru_pkg.sv
rtl/fhc_skid.sv
rtl/fhc_fifo.sv
rtl/fhc_ram_1r1w.sv
rtl/fhc_ru_unpack_window.sv
rtl/fhc_ru_unpack.sv
rtl/fhc_ru_expand.sv
rtl/fhc_ru_dl_out.sv
rtl/fhc_ru_ul_port.sv
rtl/fhc_ru_ul_align.sv
rtl/fhc_ru_ul_sum.sv
rtl/fhc_ru_regs.sv
rtl/fhc_ru_top.sv
syn/fhc_ru_medium.sv
