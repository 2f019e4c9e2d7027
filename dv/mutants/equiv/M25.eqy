# =============================================================================
# M25.eqy : selector with and without mutant M25
# =============================================================================

[gold]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_selector gold/rtl/fhc_pkg.sv gold/rtl/fhc_selector.sv
prep -top fhc_selector

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_selector gate/rtl/fhc_pkg.sv gate/rtl/fhc_selector.sv
prep -top fhc_selector

# One partition, because the two netlists differ in no register
[collect *]
group *

[strategy sat]
use sat
depth 5
