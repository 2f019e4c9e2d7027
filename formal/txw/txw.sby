# =============================================================================
# txw.sby : scheduler queue and release proofs at small sizes
# =============================================================================

# Two classes of depth four and P = 2,240 cycles
[tasks]
order
integrity
time whole
cover whole
intake entry
intake_cover entry

[options]
order: mode prove
integrity: mode prove
time: mode prove
time: depth 8
cover: mode cover
cover: depth 16
intake: mode prove
intake_cover: mode cover
intake_cover: depth 12

[engines]
order: abc pdr
integrity: abc pdr
time: smtbmc yices
cover: smtbmc yices
intake: abc pdr
intake_cover: smtbmc yices

[script]
# The order task lets the release see any time, so order and counts hold on
# every time line. The integrity task takes one queue under any legal pops
# from a zero start state, which is safe because the order task shows that
# no unwritten entry ever reaches the heads.
order: read_slang -G FREE_TIMES=1 fhc_txw_pkg.sv fhc_ram_1r1w.sv fhc_txw_queue.sv fhc_txw_release.sv fhc_txw_props.sv --top fhc_txw_props
integrity: read_slang -G FREE_POPS=1 -G NUM_CLASSES=1 fhc_txw_pkg.sv fhc_ram_1r1w.sv fhc_txw_queue.sv fhc_txw_release.sv fhc_txw_props.sv --top fhc_txw_props
whole: read_slang fhc_txw_pkg.sv fhc_ram_1r1w.sv fhc_txw_queue.sv fhc_txw_release.sv fhc_txw_props.sv --top fhc_txw_props
entry: read_slang fhc_txw_pkg.sv fhc_skid.sv fhc_txw_intake.sv fhc_txw_intake_props.sv --top fhc_txw_intake_props
~entry: prep -top fhc_txw_props
entry: prep -top fhc_txw_intake_props
order: chformal -assert -remove fhc_txw_props/a_never_early fhc_txw_props/a_present_enabled fhc_txw_props/a_time_range fhc_txw_props/a_hold_stable fhc_txw_props/*.h_*_open
integrity: chformal -assert -remove fhc_txw_props/* fhc_txw_props/*.h_*_open %d
# The time task assumes the order and integrity results
time: chformal -assert -assert2assume fhc_txw_props/* fhc_txw_props/a_never_early fhc_txw_props/a_present_enabled %u fhc_txw_props/a_time_range %u fhc_txw_props/a_hold_stable %u %d
memory_map
integrity: setundef -zero -init
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/fhc_txw_pkg.sv
../../rtl/fhc_skid.sv
../../rtl/fhc_txw_intake.sv
../../rtl/fhc_ram_1r1w.sv
../../rtl/fhc_txw_queue.sv
../../rtl/fhc_txw_release.sv
fhc_txw_props.sv
fhc_txw_intake_props.sv
