`verilator_config
// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

// Package constants serve several units and the testbench, so not every one
// is read by every build.
lint_off -rule UNUSEDPARAM -file "*fhc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*fhc_txw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*fhc_bfw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*fhc_ru_pkg.sv"

// The period functions take the whole configuration struct and read only the
// fields they need.
lint_off -rule UNUSEDSIGNAL -file "*fhc_txw_pkg.sv" -match "*function variable*'cfg'*"

// Assertions are disabled by the asynchronous reset, which makes rst_n look
// like a mixed synchronous and asynchronous net. Only the assertions read it
// without an edge.
lint_off -rule SYNCASYNCNET

// Every module takes the one configuration struct so that it can be
// specialised alike, but leaf lanes and cores do not read it.
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'CFG'*"
