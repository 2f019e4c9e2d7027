# =============================================================================
# M110.eqy : RU aligner with and without mutant M110
# =============================================================================

[gold]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_ru_ul_align gold/rtl/fhc_ru_pkg.sv gold/rtl/fhc_fifo.sv gold/rtl/fhc_ru_ul_align.sv
prep -top fhc_ru_ul_align

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_ru_ul_align gate/rtl/fhc_ru_pkg.sv gate/rtl/fhc_fifo.sv gate/rtl/fhc_ru_ul_align.sv
prep -top fhc_ru_ul_align

# fresh_q is read only in persist_absent, together with a waiting source,
# and the reset that sets fresh_q puts every source out of the section, so
# its reset value is never seen. fresh_q, state_q and persist_absent stay
# unmatched, so that the proof follows the reset into persist_absent.
[match *]
gold-nomatch persist_absent
gate-nomatch persist_absent
gold-nomatch fresh_q
gate-nomatch fresh_q
gold-nomatch state_q
gate-nomatch state_q

[strategy sat]
use sat
depth 5
