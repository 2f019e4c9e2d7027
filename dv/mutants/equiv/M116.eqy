# =============================================================================
# M116.eqy : RU registers with and without mutant M116
# =============================================================================

[gold]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_ru_regs gold/rtl/fhc_ru_pkg.sv gold/rtl/fhc_ru_regs.sv
prep -top fhc_ru_regs

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_ru_regs gate/rtl/fhc_ru_pkg.sv gate/rtl/fhc_ru_regs.sv
prep -top fhc_ru_regs

# The mutant changes only the default of count_event, and every counter's
# bit is assigned right after it, so the netlists differ in no register
[collect *]
group *

[strategy sat]
use sat
depth 5
