#!/usr/bin/env bash
# =============================================================================
# sim_cocotb.sh : run one cocotb module on Poppy
# =============================================================================
# Arguments: work folder, toplevel, source list, test module, seed.
set -euo pipefail

work=$1
toplevel=$2
sources=$3
module=$4
seed=$5

cd "$work"
python_bin=$(command -v python3)
export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$toplevel
export COCOTB_RESULTS_FILE=$work/results.xml
export PYGPI_PYTHON_BIN=$python_bin
export GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"

# Random two-state start for the design; the testbench drives every input.
exec poppy sim -f "$sources" --top "$toplevel" --timescale 1ns/1ps \
  --two-state="random:$seed" --two-state-module "$toplevel" \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)"
