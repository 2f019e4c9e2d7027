# =============================================================================
# M66.eqy : applicator sequencer with and without mutant M66
# =============================================================================

[gold]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_bfw_sequencer gold/rtl/fhc_bfw_pkg.sv gold/rtl/fhc_bfw_sequencer.sv
prep -top fhc_bfw_sequencer

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_bfw_sequencer gate/rtl/fhc_bfw_pkg.sv gate/rtl/fhc_bfw_sequencer.sv
prep -top fhc_bfw_sequencer

# last_q is read only while active_q is set, and the issue that sets
# active_q also loads last_q, so its reset value is never seen. Both flops
# stay unmatched and the proof runs through their readers.
[match *]
gold-nomatch last_q
gate-nomatch last_q
gold-nomatch active_q
gate-nomatch active_q

[strategy sat]
use sat
depth 5
