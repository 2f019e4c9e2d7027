#!/usr/bin/env bash
# =============================================================================
# sim_netlist.sh : run one cocotb module on a netlist in Poppy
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

# Four states from X, with the cell models' timing paths and checks left out
exec poppy sim -f "$sources" --top "$toplevel" --timescale 1ns/1ps \
  -nospecify --seed "$seed" \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)"
