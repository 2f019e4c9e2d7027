# =============================================================================
# ru.sby : RU unpack and aligner proofs at small sizes
# =============================================================================

# The aligner tasks run two sources with 8-beat FIFOs, a descriptor queue of
# 2, a PRB limit of 2 and a window of 4 cycles, so the second expiry comes
# at 14 counting cycles. The unpack tasks run the shipped byte window with
# sections of at most 3 PRBs. All but the credit task take beats whose TKEEP
# need not be contiguous after a packet's first. The byte task is a bounded
# check of 12 cycles from reset on packets whose beats are full up to their
# last or to one that breaks the packet. The window task proves by induction
# over 4 cycles the state invariants of the window and the cutter and that
# every section leaves after its packet came in. The sections task proves a
# section's first item and its zero fill at any depth.
[tasks]
unpack_bytes unpack
unpack_credits unpack
unpack_cover unpack
unpack_window unpack
unpack_sections unpack
align_pops align
align_order align
align_progress align
align_cover align
port_fifo port
port_cover port

[options]
unpack_bytes: mode bmc
unpack_bytes: depth 12
unpack_credits: mode prove
unpack_cover: mode cover
unpack_cover: depth 24
unpack_window: mode prove
unpack_window: depth 4
unpack_sections: mode prove
align_pops: mode prove
align_order: mode prove
align_progress: mode prove
align_cover: mode cover
align_cover: depth 24
port_fifo: mode prove
port_cover: mode cover
port_cover: depth 24

[engines]
unpack_bytes: smtbmc bitwuzla
unpack_credits: abc pdr
unpack_cover: smtbmc yices
unpack_window: smtbmc bitwuzla
unpack_sections: abc pdr
align_pops: abc pdr
align_order: abc pdr
align_progress: abc pdr
align_cover: smtbmc yices
port_fifo: abc pdr
port_cover: smtbmc yices

[script]
unpack_bytes: read_slang -G FULL_BEATS=1 -G BROKEN_BEATS=1 fhc_ru_pkg.sv fhc_skid.sv fhc_fifo.sv fhc_ru_unpack_window.sv fhc_ru_unpack.sv fhc_ru_unpack_props.sv --top fhc_ru_unpack_props
unpack_credits: read_slang fhc_ru_pkg.sv fhc_skid.sv fhc_fifo.sv fhc_ru_unpack_window.sv fhc_ru_unpack.sv fhc_ru_unpack_props.sv --top fhc_ru_unpack_props
unpack_cover: read_slang -G BROKEN_BEATS=1 fhc_ru_pkg.sv fhc_skid.sv fhc_fifo.sv fhc_ru_unpack_window.sv fhc_ru_unpack.sv fhc_ru_unpack_props.sv --top fhc_ru_unpack_props
unpack_window: read_slang -G BROKEN_BEATS=1 fhc_ru_pkg.sv fhc_skid.sv fhc_fifo.sv fhc_ru_unpack_window.sv fhc_ru_unpack.sv fhc_ru_unpack_props.sv --top fhc_ru_unpack_props
unpack_sections: read_slang -G BROKEN_BEATS=1 fhc_ru_pkg.sv fhc_skid.sv fhc_fifo.sv fhc_ru_unpack_window.sv fhc_ru_unpack.sv fhc_ru_unpack_props.sv --top fhc_ru_unpack_props
align: read_slang fhc_ru_pkg.sv fhc_skid.sv fhc_fifo.sv fhc_ram_1r1w.sv fhc_ru_ul_port.sv fhc_ru_ul_align.sv fhc_ru_align_props.sv --top fhc_ru_align_props
port: read_slang fhc_ru_pkg.sv fhc_ram_1r1w.sv fhc_ru_ul_port.sv fhc_ru_port_props.sv --top fhc_ru_port_props
unpack: prep -top fhc_ru_unpack_props
align: prep -top fhc_ru_align_props
port: prep -top fhc_ru_port_props
unpack_bytes: chformal -assert -remove fhc_ru_unpack_props/a_emit_credit fhc_ru_unpack_props/a_credit_range fhc_ru_unpack_props/a_items_owed fhc_ru_unpack_props/a_credit_count fhc_ru_unpack_props/a_window_* fhc_ru_unpack_props/a_ends_* fhc_ru_unpack_props/a_skid_* fhc_ru_unpack_props/a_peek_* fhc_ru_unpack_props/a_cutter_* fhc_ru_unpack_props/a_starts_sound fhc_ru_unpack_props/a_input_open fhc_ru_unpack_props/a_section_held fhc_ru_unpack_props/a_pending_count fhc_ru_unpack_props/a_pending fhc_ru_unpack_props/a_fill_rest fhc_ru_unpack_props/a_section_first
unpack_window: chformal -assert -remove fhc_ru_unpack_props/* fhc_ru_unpack_props/a_window_* fhc_ru_unpack_props/a_ends_* %u fhc_ru_unpack_props/a_skid_* %u fhc_ru_unpack_props/a_peek_* %u fhc_ru_unpack_props/a_cutter_* %u fhc_ru_unpack_props/a_starts_sound %u fhc_ru_unpack_props/a_input_open %u fhc_ru_unpack_props/a_section_held %u fhc_ru_unpack_props/a_pending_count %u fhc_ru_unpack_props/a_pending %u %d
unpack_sections: chformal -assert -remove fhc_ru_unpack_props/* fhc_ru_unpack_props/a_fill_rest fhc_ru_unpack_props/a_section_first %u %d
unpack_credits: chformal -assert -remove fhc_ru_unpack_props/* fhc_ru_unpack_props/a_emit_credit fhc_ru_unpack_props/a_credit_range %u fhc_ru_unpack_props/a_items_owed %u fhc_ru_unpack_props/a_credit_count %u %d
align_pops: chformal -assert -remove fhc_ru_align_props/a_watch_* fhc_ru_align_props/a_mark_opens fhc_ru_align_props/a_end_pending fhc_ru_align_props/a_pending_range fhc_ru_align_props/a_progress fhc_ru_align_props/a_window_expiry fhc_ru_align_props/a_section_progress fhc_ru_align_props/a_issue_after_second
align_order: chformal -assert -remove fhc_ru_align_props/* fhc_ru_align_props/a_watch_* fhc_ru_align_props/a_mark_opens %u fhc_ru_align_props/a_end_pending %u fhc_ru_align_props/a_pending_range %u %d
align_progress: chformal -assert -remove fhc_ru_align_props/* fhc_ru_align_props/a_progress fhc_ru_align_props/a_window_expiry %u fhc_ru_align_props/a_section_progress %u fhc_ru_align_props/a_issue_after_second %u %d
memory_map
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/fhc_ru_pkg.sv
../../rtl/fhc_skid.sv
../../rtl/fhc_fifo.sv
../../rtl/fhc_ram_1r1w.sv
../../rtl/fhc_ru_unpack_window.sv
../../rtl/fhc_ru_unpack.sv
../../rtl/fhc_ru_ul_port.sv
../../rtl/fhc_ru_ul_align.sv
fhc_ru_unpack_props.sv
fhc_ru_align_props.sv
fhc_ru_port_props.sv
