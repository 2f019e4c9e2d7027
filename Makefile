# =============================================================================
# Makefile : lint, test, elaboration, synthesis and layout targets
# =============================================================================

TOP      := fhc_top
RTL_LIST := rtl/fhc.f
SDC      := syn/fhc_top.sdc
JOBS     ?= $(shell nproc)
SUITES   ?=

SYNTH_DIR ?= build/synth
PNR_DIR   ?= build/pnr
PNR_UNITS ?= fhc_mulaw_enc fhc_bfp_bank fhc_modcomp fhc_regs fhc_ingress \
             fhc_prb_exponent fhc_inline_check fhc_select_pack

include tools/tools.mk
include tools/pnr.mk
include dv/cover/coverage.mk
include dv/mutants/mutants.mk
include formal/formal.mk

export SIM_COCOTB_HOOK SIM_NETLIST_HOOK

.PHONY: all lint test test-model test-sim elab synth gls pnr coverage mutants formal versions clean

all: lint test elab

# =============================================================================
# Lint
# =============================================================================

MACRO_BUILD := -DFHC_RAM_MACROS syn/models/fakeregfile_64x64.sv

# Both shipped builds: behavioural RAM and register-file macros
lint:
	verilator --lint-only -Wall --top-module $(TOP) lint/waivers.vlt -f $(RTL_LIST)
	verilator --lint-only -Wall --top-module $(TOP) lint/waivers.vlt $(MACRO_BUILD) -f $(RTL_LIST)
	slang --top $(TOP) -f $(RTL_LIST)
	slang --top $(TOP) $(MACRO_BUILD) -f $(RTL_LIST)

# =============================================================================
# Tests
# =============================================================================

test: test-model test-sim

test-model:
	python3 -m pytest -q -p no:cacheprovider dv/model

test-sim:
	python3 dv/run_tests.py --jobs $(JOBS) $(SUITES)

# =============================================================================
# Elaboration
# =============================================================================

elab:
	$(ELAB_CMD)

# =============================================================================
# Synthesis
# =============================================================================

synth:
	$(SYNTH_CMD)
	$(SYNTH_REPORT_CMD)

# =============================================================================
# Netlist simulation
# =============================================================================

# The synthesized top runs the gls suite from X with the platform's cell
# models, after a fresh synthesis of the current RTL.
GLS_NETLIST     ?= $(SYNTH_DIR)/$(TOP).v
GLS_CELL_DIR    ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS ?= $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v

gls: synth
	FHC_NETLIST_SOURCES="$(abspath $(GLS_NETLIST)) $(GLS_CELL_MODELS)" \
	  python3 dv/run_tests.py --sims netlist --jobs 1 gls

# =============================================================================
# Layout
# =============================================================================

# Each unit is laid out as its own top (make -j2 pnr runs two at a time). A
# unit that fails lets the others go on, and the report then fails on it.
pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(PNR_REPORT_CMD)

pnr-%:
	-$(PNR_CMD)

versions:
	$(TOOL_VERSIONS)

clean:
	rm -rf build
