# =============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# =============================================================================

TOOLS_DIR       := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Simulator hook for cocotb suites
SIM_COCOTB_HOOK := $(TOOLS_DIR)/sim_cocotb.sh

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CMD         = gatesyn lint --top $(TOP) --rules chip --no-latches -f $(RTL_LIST)

# Tool versions, for the record
TOOL_VERSIONS    = poppy --version; gatesyn --version; eqcheck --version; laypnr -version

# =============================================================================
# Synthesis
# =============================================================================

# The RAM wrapper maps the egress FIFO to register-file macros, so no memory
# over 4,096 bits may stay in flip-flops.
SYNTH_MEMORY_BITS ?= 4096
SYNTH_THREADS     ?= $(JOBS)
SYNTH_DEFINES     ?= FHC_RAM_MACROS

SYNTH_CMD          = mkdir -p $(SYNTH_DIR) && \
                     TMPDIR=/tmp gatesyn $(TOOLS_DIR)/synth.tcl $(TOP) $(RTL_LIST) $(SDC) \
                       $(SYNTH_DIR) $(SYNTH_THREADS) $(SYNTH_MEMORY_BITS) $(SYNTH_DEFINES) \
                       > $(SYNTH_DIR)/synth.log 2>&1 || \
                     { tail -n 20 $(SYNTH_DIR)/synth.log; exit 1; }
SYNTH_REPORT_CMD   = python3 $(TOOLS_DIR)/synth_report.py $(SYNTH_DIR)

# =============================================================================
# Netlist simulation
# =============================================================================

# Simulator hook for the netlist suites: four states from X, no timing paths
SIM_NETLIST_HOOK := $(TOOLS_DIR)/sim_netlist.sh
