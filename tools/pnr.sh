#!/usr/bin/env bash
# =============================================================================
# pnr.sh : synthesis, layout and equivalence check of one unit
# =============================================================================

set -u -o pipefail

if [ $# -lt 2 ]; then
  echo "usage: [RTL_LIST=F] [SDC=F] [PNR_CONFIG=F] [KEPT_MODULES=M..] pnr.sh UNIT OUT_DIR [THREADS]" >&2
  exit 2
fi

unit=$1
out_dir=$(mkdir -p "$2" && cd "$2" && pwd)
threads=${3:-$(nproc)}

# Wall-clock budget of each equivalence job, in seconds
EQ_BUDGET=${EQ_BUDGET:-3600}

tools_dir=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$tools_dir/.." && pwd)
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

export TMPDIR=/tmp

# The flow's make must not join the job server of a make that calls this
unset MAKEFLAGS MFLAGS MAKELEVEL MAKEOVERRIDES

# Each step appends its exit status to OUT_DIR/status for pnr_report.py
status_file=$out_dir/status

record() {
  echo "$1 $2" >> "$status_file"
}

# A failed step also ends the RTL proofs if they are still running
rtl_proof=

fail() {
  tail -n 30 "$1"
  if [ -n "$rtl_proof" ]; then
    touch "$eq_dir/rtl/stop"
    while kill -0 "$rtl_proof" 2>/dev/null; do
      sleep 1
      kill "$(cat "$eq_dir/rtl/pid" 2>/dev/null)" 2>/dev/null
    done
    wait "$rtl_proof"
  fi
  exit 1
}

rm -rf "$out_dir/synth" "$out_dir/flow" "$out_dir/eq" "$status_file" \
  "$out_dir/signoff.rpt"

# Sources, constraints and layout settings come from the make variables of the
# same names, with paths from the project root, and default to the engine's
input_file() {
  local path=$2
  [ "${path#/}" != "$path" ] || path=$root/$path
  if [ ! -f "$path" ]; then
    echo "pnr.sh: $1 file $path is missing" >&2
    return 1
  fi
  echo "$path"
}

rtl_list=$(input_file RTL_LIST "${RTL_LIST:-rtl/fhc.f}") || exit 2
sdc_file=$(input_file SDC "${SDC:-syn/fhc_top.sdc}") || exit 2
pnr_config=$(input_file PNR_CONFIG "${PNR_CONFIG:-syn/config.mk}") || exit 2

# Modules named here stay apart through synthesis, and the RTL proof then
# takes each of them alone and the unit with them as black boxes
kept_modules=$(echo ${KEPT_MODULES:-})

# The flow's make reads the environment, so these names go no further
unset RTL_LIST SDC PNR_CONFIG KEPT_MODULES

# =============================================================================
# Synthesis
# =============================================================================

mkdir -p "$out_dir/synth"
cd "$root"

gatesyn "$tools_dir/pnr_synth.tcl" "$out_dir/synth/stages" "$kept_modules" "$unit" \
  "$rtl_list" "$sdc_file" "$out_dir/synth" "$threads" 4096 FHC_RAM_MACROS \
  > "$out_dir/synth/synth.log" 2>&1
status=$?
record synth $status
[ $status -eq 0 ] || fail "$out_dir/synth/synth.log"

# =============================================================================
# Equivalence of the synthesized netlist and the RTL
# =============================================================================

# The proof runs in two jobs: RTL against the synthesized netlist with the
# stages as hints, then that netlist against the routed one register by
# register. The first does not depend on the layout, so it runs beside it.
# Where modules are kept, the first job is split into one proof of each kept
# module and one of the unit around them.
# eqcheck refuses inputs in its working folder, so they lie one folder below.
libraries=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeregfile_64x64.lib"
  "$lib_dir/fakeregfile_128x64.lib"
  "$lib_dir/fakeram7_256x256.lib"
)
lib_options=()
lib_list=""
for library in "${libraries[@]}"; do
  lib_options+=(--lib "$library")
  lib_list+="${lib_list:+, }'$library'"
done

eq_dir=$out_dir/eq
mkdir -p "$eq_dir/rtl/in" "$eq_dir/route/in"

# The flat reference also gives the boxes of the routed proof
gatesyn ref --top "$unit" "${lib_options[@]}" -D FHC_RAM_MACROS \
  -o "$eq_dir/rtl/in/ref.v" --findings "$eq_dir/rtl/in/ref.found" -f "$rtl_list" \
  > "$eq_dir/ref.log" 2>&1
status=$?

# Job file of one RTL proof: name, top, reference, netlist, boxes and hints
write_job() {
  cat > "$eq_dir/rtl/$1.yaml" <<YAML
input_paths:
  - ['$3', '$5']
  - ['$4', '$5']
verilog_design1_top: '$2'
verilog_design2_top: '$2'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
threads: $threads
budget_wall_s: $EQ_BUDGET
report_json: '$1.json'
YAML
  [ -z "${6:-}" ] || echo "hints: ['$6']" >> "$eq_dir/rtl/$1.yaml"
}

# Each variant of a kept module is proved against the text of that module,
# and the rest of the unit with every kept module as a black box. The stages
# are those of the flat unit and match none of these parts, so they are left
# out.
split_unit() {
  local module netlist part
  local blackboxes=()
  python3 "$tools_dir/pnr_split.py" "$out_dir/synth/$unit.v" "$eq_dir/rtl/in" \
    $kept_modules >> "$eq_dir/ref.log" 2>&1 || return 1

  for module in $kept_modules; do
    blackboxes+=(--blackbox "$module")
    gatesyn ref --top "$module" "${lib_options[@]}" -D FHC_RAM_MACROS \
      -o "$eq_dir/rtl/in/$module/ref.v" --findings "$eq_dir/rtl/in/$module/ref.found" \
      -f "$rtl_list" >> "$eq_dir/ref.log" 2>&1 || return 1
  done
  gatesyn ref --top "$unit" "${blackboxes[@]}" "${lib_options[@]}" -D FHC_RAM_MACROS \
    -o "$eq_dir/rtl/in/top/ref.v" --findings "$eq_dir/rtl/in/top/ref.found" \
    -f "$rtl_list" >> "$eq_dir/ref.log" 2>&1 || return 1

  write_job top "$unit" in/top/ref.v in/top/net.v in/top/ref.v.boxes
  rtl_parts=(top)
  for module in $kept_modules; do
    for netlist in "$eq_dir/rtl/in/$module"/net*.v; do
      netlist=$(basename "$netlist")
      part=$module.${netlist%.v}
      write_job "$part" "$module" "in/$module/ref.v" "in/$module/$netlist" \
        "in/$module/ref.v.boxes"
      rtl_parts+=("$part")
    done
  done
}

# Proofs in the order they run
rtl_parts=()
if [ $status -eq 0 ] && [ -z "$kept_modules" ]; then
  cp "$out_dir/synth/$unit.v" "$eq_dir/rtl/in/synth.v"
  cp -r "$out_dir/synth/stages" "$eq_dir/rtl/in/stages"
  write_job unit "$unit" in/ref.v in/synth.v in/ref.v.boxes in/stages
  rtl_parts=(unit)
elif [ $status -eq 0 ]; then
  split_unit
  status=$?
fi

record reference $status
[ $status -eq 0 ] || fail "$eq_dir/ref.log"

# The proofs run one after another beside the layout, each in its own budget
(
  cd "$eq_dir/rtl"
  for part in "${rtl_parts[@]}"; do
    [ ! -e stop ] || break
    eqcheck --config "$part.yaml" > "$part.log" 2>&1 &
    echo $! > pid
    wait $!
    echo $? > "$part.exit"
  done
) &
rtl_proof=$!

# =============================================================================
# Layout
# =============================================================================

# The stock flow runs on laypnr, and its synthesis step only copies the netlist
flow_options=(
  -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$pnr_config"
  PNR_UNIT="$unit"
  PNR_NETLIST="$out_dir/synth/$unit.v"
  PNR_RTL_LIST="$rtl_list"
  PNR_SDC="$sdc_file"
  WORK_HOME="$out_dir/flow"
  OPENROAD_EXE="$(command -v laypnr)"
  NUM_CORES="$threads"
)

make "${flow_options[@]}" > "$out_dir/flow.log" 2>&1
status=$?
record flow $status
[ $status -eq 0 ] || fail "$out_dir/flow.log"

# =============================================================================
# Sign-off figures
# =============================================================================

# Setup and hold of data paths and recovery and removal of asynchronous set
# and clear pins at each corner on the extracted parasitics, then the reset
# pins left untimed, and cells, die and wiring of the final layout
cat > "$out_dir/signoff.tcl" <<'TCL'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $::env(RESULTS_DIR)/6_final.spef

set report $::env(SIGNOFF_REPORT)
close [open $report w]
set check_kinds {
  setup     -max_delay
  hold      -min_delay
  recovery  -recovery
  removal   -removal
}
foreach corner $::env(CORNERS) {
  foreach {check option} $check_kinds {
    set channel [open $report a]
    puts $channel "== $check $corner"
    close $channel
    report_check_types -scenes $corner $option -format end -digits 2 \
      -no_line_splits >> $report
  }
}

# A set or clear pin fed from a port or a register must have both checks. Pins
# tied to a constant have no path and are left out.
set reset_pins 0
set untimed_reset_pins 0
foreach pin [all_registers -async_pins] {
  set live 0
  foreach start [get_fanin -to $pin -startpoints_only] {
    if {[get_property $start is_port] || [get_property $start is_register_clock]} {
      set live 1
      break
    }
  }
  if {!$live} {
    continue
  }
  incr reset_pins
  set late  [get_property $pin slack_max]
  set early [get_property $pin slack_min]
  if {![string is double -strict $late] || ![string is double -strict $early]
      || $late > 1e29 || $early > 1e29} {
    incr untimed_reset_pins
  }
}

set block [ord::get_db_block]
set cells 0
set macros 0
foreach instance [$block getInsts] {
  set type [[$instance getMaster] getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type ni {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    incr cells
  }
}

set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set units [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $units / $units}]

set channel [open $report a]
puts $channel "== figures"
puts $channel "reset_pins $reset_pins"
puts $channel "untimed_reset_pins $untimed_reset_pins"
puts $channel "cells $cells"
puts $channel "macros $macros"
puts $channel "die_area $die_area"
puts $channel "unrouted_nets $unrouted"
puts $channel "wiring_faults [check_wiring]"
close $channel
TCL

SIGNOFF_REPORT="$out_dir/signoff.rpt" make "${flow_options[@]}" \
  RUN_SCRIPT="$out_dir/signoff.tcl" RUN_LOG_NAME_STEM=6_signoff run \
  > "$out_dir/signoff.log" 2>&1
status=$?
record signoff $status
[ $status -eq 0 ] || fail "$out_dir/signoff.log"

# =============================================================================
# Equivalence of the routed and the synthesized netlist
# =============================================================================

cp "$out_dir/synth/$unit.v" "$eq_dir/route/in/synth.v"
cp "$out_dir/flow/results/asap7/$unit/base/6_final.v" "$eq_dir/route/in/routed.v"
cp "$eq_dir/rtl/in/ref.v.boxes" "$eq_dir/route/in/boxes.v"

cat > "$eq_dir/route/job.yaml" <<YAML
input_paths:
  - ['in/synth.v', 'in/boxes.v']
  - ['in/routed.v', 'in/boxes.v']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$lib_list]
mode: strict
clock: ['clk']
threads: $threads
budget_wall_s: $EQ_BUDGET
YAML

(cd "$eq_dir/route" && eqcheck --config job.yaml > eqcheck.log 2>&1; echo $? > eqcheck.exit)

wait $rtl_proof

# Verdict of one proof from its log and exit status
verdict_of() {
  local code verdict
  code=$(cat "$1.exit" 2>/dev/null || echo 5)
  verdict=$(grep -h 'Verdict:' "$1.log" 2>/dev/null | tail -n 1 | sed 's/.*Verdict: *//')
  echo "$code ${verdict:-none (exit $code)}"
}

# The RTL verdict is that of the first proof that failed, or else of the
# first proof. Each part follows the two verdicts when the unit is split.
rtl_code=
rtl_verdict=
part_lines=()
for part in "${rtl_parts[@]}"; do
  read -r code verdict <<< "$(verdict_of "$eq_dir/rtl/$part")"
  part_lines+=("rtl:$part $verdict")
  if [ -z "$rtl_code" ] || { [ "$rtl_code" -eq 0 ] && [ "$code" -ne 0 ]; }; then
    rtl_code=$code
    rtl_verdict=$verdict
  fi
done
read -r route_code route_verdict <<< "$(verdict_of "$eq_dir/route/eqcheck")"

status=0
[ "$rtl_code" -eq 0 ] || status=$rtl_code
[ "$route_code" -eq 0 ] || status=$route_code
{
  echo "rtl $rtl_verdict"
  echo "route $route_verdict"
  if [ ${#part_lines[@]} -gt 1 ]; then
    printf '%s\n' "${part_lines[@]}"
  fi
} > "$eq_dir/verdict.txt"
record equivalence $status
cat "$eq_dir/verdict.txt"
[ $status -eq 0 ] || exit 1
