# =============================================================================
# M13.eqy : BFP bank with and without mutant M13
# =============================================================================

[gold]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_bfp_bank gold/rtl/fhc_pkg.sv gold/rtl/fhc_bfp_lane.sv gold/rtl/fhc_bfp_bank.sv
prep -flatten -top fhc_bfp_bank

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_bfp_bank gate/rtl/fhc_pkg.sv gate/rtl/fhc_bfp_lane.sv gate/rtl/fhc_bfp_bank.sv
prep -flatten -top fhc_bfp_bank

# The mutant differs in the sticky flop, and its effect is masked by the half
# flop, so both stay inside the partition of the rounded sum
[match *]
gold-nomatch *.shifted
gate-nomatch *.shifted
gold-nomatch *.half
gate-nomatch *.half
gold-nomatch *.sticky
gate-nomatch *.sticky

[strategy sat]
use sat
depth 5
