# =============================================================================
# bfw.sby : applicator slot, credit and table proofs at small sizes
# =============================================================================

# Eight antennas and the shipped 16 layers and 256 beams. The cover tasks
# take at most two layers, so that short traces reach every point.
[tasks]
buffer buf
buffer_cover buf
ingress ing
ingress_cover ing
result res
result_cover res
table tab
table_cover tab

[options]
buffer: mode prove
buffer_cover: mode cover
buffer_cover: depth 24
ingress: mode prove
ingress_cover: mode cover
ingress_cover: depth 24
result: mode prove
result: depth 10
result_cover: mode cover
result_cover: depth 40
table: mode prove
table_cover: mode cover
table_cover: depth 24

[engines]
buffer: abc pdr
buffer_cover: smtbmc yices
ingress: abc pdr
ingress_cover: smtbmc yices
result: smtbmc yices
result_cover: smtbmc yices
table: abc pdr
table_cover: smtbmc yices

[script]
buffer: read_slang fhc_bfw_pkg.sv fhc_ram_1r1w.sv fhc_bfw_prb_buffer.sv fhc_bfw_buffer_props.sv --top fhc_bfw_buffer_props
buffer_cover: read_slang -G MAX_LAYERS=2 fhc_bfw_pkg.sv fhc_ram_1r1w.sv fhc_bfw_prb_buffer.sv fhc_bfw_buffer_props.sv --top fhc_bfw_buffer_props
ingress: read_slang fhc_bfw_pkg.sv fhc_fifo.sv fhc_skid.sv fhc_ram_1r1w.sv fhc_bfw_ingress.sv fhc_bfw_prb_buffer.sv fhc_bfw_ingress_props.sv --top fhc_bfw_ingress_props
ingress_cover: read_slang -G MAX_LAYERS=2 fhc_bfw_pkg.sv fhc_fifo.sv fhc_skid.sv fhc_ram_1r1w.sv fhc_bfw_ingress.sv fhc_bfw_prb_buffer.sv fhc_bfw_ingress_props.sv --top fhc_bfw_ingress_props
# The result task is proved by k-induction with the lemmas of its harness
result: read_slang fhc_bfw_pkg.sv fhc_bfw_sequencer.sv fhc_bfw_egress.sv fhc_bfw_result_props.sv --top fhc_bfw_result_props
result_cover: read_slang -G MAX_LAYERS=2 fhc_bfw_pkg.sv fhc_bfw_sequencer.sv fhc_bfw_egress.sv fhc_bfw_result_props.sv --top fhc_bfw_result_props
table: read_slang fhc_bfw_pkg.sv fhc_ram_1rw.sv fhc_bfw_sequencer.sv fhc_bfw_beam_table.sv fhc_bfw_table_props.sv --top fhc_bfw_table_props
table_cover: read_slang -G MAX_LAYERS=2 -G BEAMS=4 fhc_bfw_pkg.sv fhc_ram_1rw.sv fhc_bfw_sequencer.sv fhc_bfw_beam_table.sv fhc_bfw_table_props.sv --top fhc_bfw_table_props
buf: prep -top fhc_bfw_buffer_props
ing: prep -top fhc_bfw_ingress_props
res: prep -top fhc_bfw_result_props
tab: prep -top fhc_bfw_table_props
memory_map
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/fhc_bfw_pkg.sv
../../rtl/fhc_fifo.sv
../../rtl/fhc_skid.sv
../../rtl/fhc_ram_1r1w.sv
../../rtl/fhc_ram_1rw.sv
../../rtl/fhc_bfw_ingress.sv
../../rtl/fhc_bfw_prb_buffer.sv
../../rtl/fhc_bfw_sequencer.sv
../../rtl/fhc_bfw_beam_table.sv
../../rtl/fhc_bfw_egress.sv
fhc_bfw_buffer_props.sv
fhc_bfw_ingress_props.sv
fhc_bfw_result_props.sv
fhc_bfw_table_props.sv
