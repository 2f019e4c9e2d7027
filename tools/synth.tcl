# =============================================================================
# synth.tcl : gatesyn run of the top at the ASAP7 slow corner
# =============================================================================

# Words: top, file list, constraints, output folder, threads, memory limit and
# any number of macros to define (NAME or NAME=VALUE)
if {[llength $argv] < 6} {
  puts stderr "usage: gatesyn synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS MEMORY_LIMIT \[DEFINE ..\]"
  exit 2
}
set defines [lassign $argv top file_list sdc_file out_dir threads memory_limit]

if {![info exists env(FLOW_HOME)]} {
  puts stderr "FLOW_HOME is not set"
  exit 2
}
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Unit of a flattened name: the top's module instance that holds it
proc unit_of {name} {
  global units
  set parts [split $name /]
  if {[llength $parts] > 1 && [dict exists $units [lindex $parts 0]]} {
    return [lindex $parts 0]
  }
  return top
}

file mkdir $out_dir

# =============================================================================
# Sources
# =============================================================================

# The file list holds sources, +incdir+ and +define+ words, one or more a line,
# with paths from the current folder.
set sources  {}
set includes {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  regsub {//.*$} $line {} line
  regsub {#.*$} $line {} line
  foreach word $line {
    if {[string match {+incdir+*} $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} { lappend includes $dir }
      }
    } elseif {[string match {+define+*} $word]} {
      foreach define [split [string range $word 8 end] +] {
        if {$define ne ""} { lappend defines $define }
      }
    } elseif {[string match {[-+]*} $word]} {
      puts stderr "file list word not understood: $word"
      exit 2
    } else {
      lappend sources $word
    }
  }
}
close $list_channel

if {[llength $sources] == 0} {
  puts stderr "file list $file_list names no sources"
  exit 2
}

# =============================================================================
# Libraries
# =============================================================================

# RVT cells at the slow corner (SS, 0.63 V, 100 C), as the platform's WC set
set libraries [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
]

# Register-file and RAM macros go last, as the first library sets the time
# unit
foreach macro {fakeregfile_64x64 fakeregfile_32x46 fakeregfile_128x64 fakeram7_256x256} {
  lappend libraries $lib_dir/$macro.lib
}

read_liberty $libraries

# Cells that the platform bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# =============================================================================
# Design
# =============================================================================

set read_options [list -top $top]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach define $defines {
  lappend read_options -define $define
}
read_rtl {*}$read_options $sources

set_thread_count $threads

# Modules stay apart so that cells and paths can be counted per unit, while
# logic is still optimised across their borders as in a flat build.
set_keep_hierarchy -all -across

set_reset_inputs rst_n
set_design_rules -same_polarity
set_memory_limit $memory_limit

read_sdc $sdc_file

# Units are the module instances of the top. Queries link the design, so
# they wait for the constraints, and they no longer see kept instances once
# synthesis has run.
set units [dict create]
foreach cell [get_cells * -filter "is_hierarchical == true"] {
  dict set units [get_full_name $cell] [get_property $cell ref_name]
}

# =============================================================================
# Synthesis
# =============================================================================

synthesize

write_netlist $out_dir/$top.v

# =============================================================================
# Reports
# =============================================================================

report_results                   > $out_dir/results.rpt
report_worst_slack               > $out_dir/wns.rpt
report_tns                       > $out_dir/tns.rpt
report_design_area               > $out_dir/area.rpt
report_cell_usage -flat          > $out_dir/cells.rpt
report_memories                  > $out_dir/memories.rpt
report_estimate -path_count 4    > $out_dir/estimate.rpt
report_checks -group_count 10    > $out_dir/paths.rpt
report_check_types               > $out_dir/design_rules.rpt

# Cells, registers and area of each unit
set unit_cells     [dict create]
set unit_registers [dict create]
set unit_area      [dict create]
foreach cell [get_cells *] {
  set instance [unit_of [get_full_name $cell]]
  dict incr unit_cells $instance
  set area [get_property $cell area]
  if {[dict exists $unit_area $instance]} {
    set area [expr {$area + [dict get $unit_area $instance]}]
  }
  dict set unit_area $instance $area
}
set macros [get_cells * -filter "is_memory == true || is_macro == true"]
set macro_names [lmap macro $macros {get_full_name $macro}]
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  if {$name ni $macro_names} {
    dict incr unit_registers [unit_of $name]
  }
}

set channel [open $out_dir/unit_area.rpt w]
foreach {instance module} [concat $units [list top $top]] {
  set cells     [expr {[dict exists $unit_cells $instance] ? [dict get $unit_cells $instance] : 0}]
  set registers [expr {[dict exists $unit_registers $instance] ? [dict get $unit_registers $instance] : 0}]
  set area      [expr {[dict exists $unit_area $instance] ? [dict get $unit_area $instance] : 0.0}]
  puts $channel [format "%-18s %-16s %8d %8d %12.3f" $module $instance $cells $registers $area]
}
close $channel

# Worst endpoint of each unit, by the instance that holds the endpoint
set endpoints [concat [all_registers -data_pins] [all_outputs]]
foreach macro $macros {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    lappend endpoints $pin
  }
}
set worst [dict create]
foreach endpoint $endpoints {
  set name  [get_full_name $endpoint]
  set slack [get_property $endpoint slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set instance [unit_of $name]
  if {![dict exists $worst $instance] || $slack < [lindex [dict get $worst $instance] 2]} {
    dict set worst $instance [list $endpoint $name $slack]
  }
}

set unit_report $out_dir/units.rpt
set channel [open $unit_report w]
close $channel
foreach {instance module} [concat $units [list top $top]] {
  set channel [open $unit_report a]
  if {![dict exists $worst $instance]} {
    puts $channel "Unit $module $instance none"
    close $channel
    continue
  }
  lassign [dict get $worst $instance] endpoint name slack
  puts $channel "Unit $module $instance $name"
  close $channel
  report_checks -to $endpoint >> $unit_report
}
