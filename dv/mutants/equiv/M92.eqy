# =============================================================================
# M92.eqy : RU unpack unit with and without mutant M92
# =============================================================================

# The cutter flops start at their reset values, so that the proof starts
# from a reset as the unit does. Every flop left out here starts free.
[gold]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_ru_unpack gold/rtl/fhc_ru_pkg.sv gold/rtl/fhc_skid.sv gold/rtl/fhc_fifo.sv gold/rtl/fhc_ru_unpack_window.sv gold/rtl/fhc_ru_unpack.sv
prep -top fhc_ru_unpack
setattr -set init 2'b00 w:mode_q
setattr -set init 1'b0 w:filling_q w:cut_valid_q

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top fhc_ru_unpack gate/rtl/fhc_ru_pkg.sv gate/rtl/fhc_skid.sv gate/rtl/fhc_fifo.sv gate/rtl/fhc_ru_unpack_window.sv gate/rtl/fhc_ru_unpack.sv
prep -top fhc_ru_unpack
setattr -set init 2'b00 w:mode_q
setattr -set init 1'b0 w:filling_q w:cut_valid_q

# section_stream_q is read only by a cut outside header mode, and every way
# out of header or discard mode takes a section header, which loads it. The
# cutter's mode, its decision and the cut stage stay unmatched, so that the
# proof sees that rule from the reset on.
[match *]
gold-nomatch section_stream_q
gate-nomatch section_stream_q
gold-nomatch cut_stream_q
gate-nomatch cut_stream_q
gold-nomatch cut_valid_q
gate-nomatch cut_valid_q
gold-nomatch mode_q
gate-nomatch mode_q
gold-nomatch mode_next
gate-nomatch mode_next
gold-nomatch filling_q
gate-nomatch filling_q
gold-nomatch filling_next
gate-nomatch filling_next
gold-nomatch use_header
gate-nomatch use_header
gold-nomatch act
gate-nomatch act
gold-nomatch emit
gate-nomatch emit
gold-nomatch emit_fill
gate-nomatch emit_fill
gold-nomatch take_header
gate-nomatch take_header
gold-nomatch advance
gate-nomatch advance
gold-nomatch close_pop
gate-nomatch close_pop

[strategy sat]
use sat
depth 5

# A stall can hold the cutter in any mode for any number of cycles, so the
# partitions of the cut stage need an unbounded engine
[strategy pdr]
use sby
engine abc pdr
