# =============================================================================
# M38.eqy : scheduler registers with and without mutant M38
# =============================================================================

[gold]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_txw_regs gold/rtl/fhc_txw_pkg.sv gold/rtl/fhc_txw_regs.sv
prep -top fhc_txw_regs

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_txw_regs gate/rtl/fhc_txw_pkg.sv gate/rtl/fhc_txw_regs.sv
prep -top fhc_txw_regs

[strategy sat]
use sat
depth 5
