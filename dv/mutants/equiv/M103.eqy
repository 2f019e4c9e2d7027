# =============================================================================
# M103.eqy : RU downlink output with and without mutant M103
# =============================================================================

[gold]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_ru_dl_out gold/rtl/fhc_ru_pkg.sv gold/rtl/fhc_fifo.sv gold/rtl/fhc_ru_dl_out.sv
prep -top fhc_ru_dl_out

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_ru_dl_out gate/rtl/fhc_ru_pkg.sv gate/rtl/fhc_fifo.sv gate/rtl/fhc_ru_dl_out.sv
prep -top fhc_ru_dl_out

# The mutant changes only the default of send_user, and every TUSER field is
# assigned right after it, so the netlists differ in no register
[collect *]
group *

[strategy sat]
use sat
depth 5
