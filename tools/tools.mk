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
