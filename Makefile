# =============================================================================
# Makefile : lint, test, elaboration, synthesis and layout targets
# =============================================================================

# Each block has its own top, file list and constraints. Targets that take
# one block use TOP (make synth TOP=fhc_txw_top); lint and elab take all,
# and the wrappers too.
BLOCKS               := fhc_top fhc_txw_top fhc_bfw_top fhc_ru_top
RTL_LIST_fhc_top     := rtl/fhc.f
RTL_LIST_fhc_txw_top := rtl/fhc_txw.f
RTL_LIST_fhc_bfw_top := rtl/fhc_bfw.f
RTL_LIST_fhc_ru_top  := rtl/fhc_ru.f
SDC_fhc_top          := syn/fhc_top.sdc
SDC_fhc_txw_top      := syn/fhc_txw_top.sdc
SDC_fhc_bfw_top      := syn/fhc_bfw_top.sdc
SDC_fhc_ru_top       := syn/fhc_ru_top.sdc

# The applicator's layout top: the reduced size in a wrapper of the same ports
RTL_LIST_fhc_bfw_small := syn/fhc_bfw_small.f
SDC_fhc_bfw_small      := syn/fhc_bfw_top.sdc

# Wrapper tops of other sizes, of the same ports, that lint and elab also check
WRAPPERS                := fhc_ru_medium
RTL_LIST_fhc_ru_medium  := syn/fhc_ru_medium.f
SDC_fhc_ru_medium       := syn/fhc_ru_top.sdc

TOP      ?= fhc_top
RTL_LIST ?= $(RTL_LIST_$(TOP))
SDC      ?= $(SDC_$(TOP))
JOBS     ?= $(shell nproc)
SUITES   ?=

SYNTH_DIR ?= build/synth
PNR_DIR    ?= build/pnr
PNR_CONFIG ?= syn/config.mk
PNR_UNITS  ?= fhc_mulaw_enc fhc_bfp_bank fhc_modcomp fhc_regs fhc_ingress \
              fhc_prb_exponent fhc_inline_check fhc_select_pack

# Modules that stay apart through a unit's synthesis, so that its equivalence
# is proved module by module (PNR_KEPT_<unit>)
PNR_KEPT_fhc_modcomp := fhc_modcomp_lane

include tools/tools.mk
include tools/pnr.mk
include dv/cover/coverage.mk
include dv/mutants/mutants.mk
include formal/formal.mk

export SIM_COCOTB_HOOK SIM_NETLIST_HOOK

.PHONY: all lint test test-model test-sim elab elab-one synth gls pnr pnr-txw pnr-bfw pnr-top pnr-ru coverage \
        mutants formal \
        versions clean

all: lint test elab

# =============================================================================
# Lint
# =============================================================================

MACRO_BUILD := -DFHC_RAM_MACROS syn/models/fakeregfile_64x64.sv syn/models/fakeregfile_128x64.sv syn/models/fakeram7_256x256.sv

# Both shipped builds of every block and wrapper: behavioural RAMs and RAM macros
lint: $(addprefix lint-,$(BLOCKS) $(WRAPPERS))

lint-%:
	verilator --lint-only -Wall --top-module $* lint/waivers.vlt -f $(RTL_LIST_$*)
	verilator --lint-only -Wall --top-module $* lint/waivers.vlt $(MACRO_BUILD) -f $(RTL_LIST_$*)
	slang --top $* -f $(RTL_LIST_$*)
	slang --top $* $(MACRO_BUILD) -f $(RTL_LIST_$*)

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

elab: $(addprefix elab-,$(BLOCKS) $(WRAPPERS))

elab-%:
	$(MAKE) --no-print-directory elab-one TOP=$*

elab-one:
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

# The synthesized top runs its own netlist suite from X with the platform's
# cell models, after a fresh synthesis of the current RTL. The applicator
# runs at its layout size, through the wrapper top (make gls TOP=fhc_bfw_small).
GLS_SUITE_fhc_top       := gls
GLS_SUITE_fhc_txw_top   := txw_gls
GLS_SUITE_fhc_bfw_small := bfw_gls
GLS_SUITE_fhc_ru_top    := ru_gls

GLS_SUITE       ?= $(GLS_SUITE_$(TOP))
GLS_OUT         ?= build/tests
GLS_NETLIST     ?= $(SYNTH_DIR)/$(TOP).v
GLS_CELL_DIR    ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS ?= $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v

gls: synth
	$(if $(GLS_SUITE),,$(error no netlist suite for $(TOP)))
	FHC_NETLIST_SOURCES="$(abspath $(GLS_NETLIST)) $(GLS_CELL_MODELS)" \
	  python3 dv/run_tests.py --sims netlist --jobs 1 --out $(GLS_OUT) $(GLS_SUITE)

# =============================================================================
# Layout
# =============================================================================

# Each unit is laid out as its own top (make -j2 pnr runs two at a time). A
# unit that fails lets the others go on, and the report then fails on it.
pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(PNR_REPORT_CMD)

pnr-%:
	-$(PNR_CMD)

# The scheduler is laid out whole, from its own file list and constraints
pnr-txw:
	$(MAKE) --no-print-directory pnr TOP=fhc_txw_top PNR_UNITS=fhc_txw_top \
	  PNR_DIR=build/pnr_txw

# The applicator is laid out whole at eight antennas, through its wrapper top
pnr-bfw:
	$(MAKE) --no-print-directory pnr TOP=fhc_bfw_small PNR_UNITS=fhc_bfw_small \
	  PNR_DIR=build/pnr_bfw

# The engine is also laid out whole, so that the paths between its units and
# its reset tree are timed after routing
pnr-top:
	$(MAKE) --no-print-directory pnr TOP=fhc_top PNR_UNITS=fhc_top \
	  PNR_DIR=build/pnr_top

# The RU block is laid out whole at full size
pnr-ru:
	$(MAKE) --no-print-directory pnr TOP=fhc_ru_top PNR_UNITS=fhc_ru_top \
	  PNR_DIR=build/pnr_ru

versions:
	$(TOOL_VERSIONS)

clean:
	rm -rf build
