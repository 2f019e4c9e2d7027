# =============================================================================
# counters.sby : statistics counters of both register units, wrap included
# =============================================================================

# Each register unit with a legal APB master and free events. Counts are
# free to reach 2^32, so an unbounded proof covers the wrap. The checkers
# are the ones the simulations bind, from dv/.
[tasks]
txw
engine

[options]
mode prove

[engines]
abc pdr

[script]
txw: read_slang -D SYNTHESIS fhc_txw_pkg.sv fhc_txw_regs.sv fhc_counter_check.sv fhc_txw_counter_sva.sv fhc_counter_apb_master.sv fhc_txw_counter_props.sv --top fhc_txw_counter_props
engine: read_slang -D SYNTHESIS fhc_pkg.sv fhc_regs.sv fhc_counter_check.sv fhc_regs_counter_sva.sv fhc_counter_apb_master.sv fhc_regs_counter_props.sv --top fhc_regs_counter_props
txw: prep -top fhc_txw_counter_props
engine: prep -top fhc_regs_counter_props
setundef -undriven -anyseq

[files]
../../rtl/fhc_txw_pkg.sv
../../rtl/fhc_txw_regs.sv
../../rtl/fhc_pkg.sv
../../rtl/fhc_regs.sv
../../dv/tb/fhc_counter_check.sv
../../dv/tests/txw_top/fhc_txw_counter_sva.sv
../../dv/tests/top_regs/fhc_regs_counter_sva.sv
fhc_counter_apb_master.sv
fhc_txw_counter_props.sv
fhc_regs_counter_props.sv
