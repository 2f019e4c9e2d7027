# =============================================================================
# M96.eqy : RU expander with and without mutant M96
# =============================================================================

[gold]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_ru_expand gold/rtl/fhc_ru_pkg.sv gold/rtl/fhc_ru_expand.sv
prep -top fhc_ru_expand

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_ru_expand gate/rtl/fhc_ru_pkg.sv gate/rtl/fhc_ru_expand.sv
prep -top fhc_ru_expand

[strategy sat]
use sat
depth 5
