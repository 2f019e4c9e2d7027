# =============================================================================
# M37.eqy : release unit with and without mutant M37
# =============================================================================

[gold]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_txw_release gold/rtl/fhc_txw_pkg.sv gold/rtl/fhc_txw_release.sv
prep -top fhc_txw_release

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_txw_release gate/rtl/fhc_txw_pkg.sv gate/rtl/fhc_txw_release.sv
prep -top fhc_txw_release

# The mutant changes only the diagonal of first, which the leader mask never
# reads, so first is left unmatched and the proof runs through its readers
[match *]
gold-nomatch first
gate-nomatch first

[strategy sat]
use sat
depth 5
