# =============================================================================
# packer.sby : packer proofs at small bus and record sizes
# =============================================================================

# Tasks tagged small run at two bus bytes and records of at most three
# bytes; the others at four bus bytes and records of at most seven.
[tasks]
prove
prove_small small
prove_bytes small
bmc
cover

[options]
prove: mode prove
prove_small: mode prove
prove_bytes: mode prove
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 24

[engines]
# The engine passes -l to pdr, an anytime schedule whose time-outs follow the
# machine's load, so the byte proof took from one to eleven minutes. In the
# small tasks a second -l turns the schedule off, which makes each run
# repeatable, and signal correspondence and one rewrite ahead of pdr bring
# each near one minute.
prove: abc pdr
prove_small: abc scorr; dc2; pdr -l
prove_bytes: abc scorr; dc2; pdr -l
bmc: abc bmc3
cover: smtbmc yices

[script]
small: read_slang -G BUS_BYTES=2 -G MAX_REC_BYTES=3 -G LEN_W=2 -G COUNT_W=2 fhc_pkg.sv fhc_ram_1r1w.sv fhc_egress_fifo.sv fhc_packer_core.sv fhc_packer_props.sv --top fhc_packer_props
~small: read_slang fhc_pkg.sv fhc_ram_1r1w.sv fhc_egress_fifo.sv fhc_packer_core.sv fhc_packer_props.sv --top fhc_packer_props
prep -top fhc_packer_props
prove: chformal -assert -remove fhc_packer_props/a_byte_value fhc_packer_props/a_packet_end fhc_packer_props/a_flush_cut fhc_packer_props/a_header_progress fhc_packer_props/a_credit_progress
prove_small: chformal -assert -remove fhc_packer_props/a_byte_value fhc_packer_props/a_header_progress fhc_packer_props/a_credit_progress
prove_bytes: chformal -assert -remove fhc_packer_props/a_* fhc_packer_props/a_byte_value %d
memory_map
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/fhc_pkg.sv
../../rtl/fhc_ram_1r1w.sv
../../rtl/fhc_egress_fifo.sv
../../rtl/fhc_packer_core.sv
fhc_packer_props.sv
