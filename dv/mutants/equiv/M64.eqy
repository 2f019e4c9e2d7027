# =============================================================================
# M64.eqy : applicator lane with and without mutant M64
# =============================================================================

[gold]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_bfw_lane gold/rtl/fhc_bfw_pkg.sv gold/rtl/fhc_bfw_lane.sv
prep -top fhc_bfw_lane

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_bfw_lane gate/rtl/fhc_bfw_pkg.sv gate/rtl/fhc_bfw_lane.sv
prep -top fhc_bfw_lane

# The reset value of combine_last reaches accumulate_last one cycle after
# the release, when accumulate_valid is still low from the reset. The last
# and valid flops of both stages stay unmatched, so that the proof follows
# the pair from reset into scale_valid and scale_shift.
[match *]
gold-nomatch combine_last
gate-nomatch combine_last
gold-nomatch accumulate_last
gate-nomatch accumulate_last
gold-nomatch combine_valid
gate-nomatch combine_valid
gold-nomatch accumulate_valid
gate-nomatch accumulate_valid

[strategy sat]
use sat
depth 5
