# =============================================================================
# credit.sby : egress credit loop proofs at small and shipped FIFO depths
# =============================================================================

# The egress FIFO holds 8 beats, 5 in the odd task and the shipped 64 in the
# full task. The other configuration fields keep their shipped values.
[tasks]
prove
prove_odd
prove_full
cover

[options]
prove: mode prove
prove: depth 3
prove_odd: mode prove
prove_odd: depth 3
prove_full: mode prove
prove_full: depth 3
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
prove_odd: smtbmc bitwuzla
prove_full: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -G FIFO_DEPTH=8 fhc_pkg.sv fhc_skid.sv fhc_fifo.sv fhc_ingress.sv fhc_ram_1r1w.sv fhc_egress_fifo.sv fhc_packer_core.sv fhc_selector.sv fhc_select_pack.sv fhc_credit_props.sv --top fhc_credit_props
prove_odd: read_slang -G FIFO_DEPTH=5 fhc_pkg.sv fhc_skid.sv fhc_fifo.sv fhc_ingress.sv fhc_ram_1r1w.sv fhc_egress_fifo.sv fhc_packer_core.sv fhc_selector.sv fhc_select_pack.sv fhc_credit_props.sv --top fhc_credit_props
prove_full: read_slang -G FIFO_DEPTH=64 fhc_pkg.sv fhc_skid.sv fhc_fifo.sv fhc_ingress.sv fhc_ram_1r1w.sv fhc_egress_fifo.sv fhc_packer_core.sv fhc_selector.sv fhc_select_pack.sv fhc_credit_props.sv --top fhc_credit_props
cover: read_slang -G FIFO_DEPTH=8 fhc_pkg.sv fhc_skid.sv fhc_fifo.sv fhc_ingress.sv fhc_ram_1r1w.sv fhc_egress_fifo.sv fhc_packer_core.sv fhc_selector.sv fhc_select_pack.sv fhc_credit_props.sv --top fhc_credit_props
prep -top fhc_credit_props
memory_map
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/fhc_pkg.sv
../../rtl/fhc_skid.sv
../../rtl/fhc_fifo.sv
../../rtl/fhc_ingress.sv
../../rtl/fhc_ram_1r1w.sv
../../rtl/fhc_egress_fifo.sv
../../rtl/fhc_packer_core.sv
../../rtl/fhc_selector.sv
../../rtl/fhc_select_pack.sv
fhc_credit_props.sv
