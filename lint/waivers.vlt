`verilator_config
// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

// Package constants serve several units and the testbench, so not every one
// is read by every build.
lint_off -rule UNUSEDPARAM -file "*fhc_pkg.sv"

// Assertions are disabled by the asynchronous reset, which makes rst_n look
// like a mixed synchronous and asynchronous net. Only the assertions read it
// without an edge.
lint_off -rule SYNCASYNCNET

// Every module takes the one configuration struct so that it can be
// specialised alike, but leaf lanes and cores do not read it.
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'CFG'*"
