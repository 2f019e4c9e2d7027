rtl/fhc_bfw_pkg.sv
rtl/fhc_skid.sv
rtl/fhc_fifo.sv
rtl/fhc_ram_1r1w.sv
rtl/fhc_ram_1rw.sv
rtl/fhc_bfw_ingress.sv
rtl/fhc_bfw_prb_buffer.sv
rtl/fhc_bfw_beam_table.sv
rtl/fhc_bfw_sequencer.sv
rtl/fhc_bfw_lane.sv
rtl/fhc_bfw_mac_array.sv
rtl/fhc_bfw_egress.sv
rtl/fhc_bfw_regs.sv
rtl/fhc_bfw_top.sv
syn/fhc_bfw_small.sv
