`verilator_config
// =============================================================================
// verilator.vlt : lint waivers, each with its reason
// =============================================================================

// Package constants serve several units and the testbench, so not every one
// is read by every build.
lint_off -rule UNUSEDPARAM -file "*/rtl/fhc_pkg.sv"
