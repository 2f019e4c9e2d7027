rtl/fhc_pkg.sv
rtl/fhc_bfp_bank.sv
rtl/fhc_bfp_expand.sv
rtl/fhc_bfp_lane.sv
rtl/fhc_budget_compare.sv
rtl/fhc_egress_fifo.sv
rtl/fhc_energy_sum.sv
rtl/fhc_fifo.sv
rtl/fhc_ingress.sv
rtl/fhc_inline_check.sv
rtl/fhc_lzc.sv
rtl/fhc_minmax_tree.sv
rtl/fhc_mod_expand.sv
rtl/fhc_modcomp.sv
rtl/fhc_modcomp_lane.sv
rtl/fhc_mulaw_enc.sv
rtl/fhc_mulaw_expand.sv
rtl/fhc_mulaw_lane.sv
rtl/fhc_packer_core.sv
rtl/fhc_prb_exponent.sv
rtl/fhc_ram_1r1w.sv
rtl/fhc_regs.sv
rtl/fhc_select_pack.sv
rtl/fhc_selector.sv
rtl/fhc_skid.sv
rtl/fhc_top.sv
