# =============================================================================
# pnr_synth.tcl : unit synthesis for layout, with stages kept
# =============================================================================

# Words: stages folder, modules kept apart (one word, empty for none), then
# the words of synth.tcl

# The stages guide the equivalence check of the routed netlist. They do not
# change the netlist, so synth.tcl runs as it stands with -stages added.
set stages_dir [lindex $argv 0]
set kept_modules [lindex $argv 1]
set argv [lrange $argv 2 end]

rename synthesize synthesize_plain
proc synthesize {args} {
  synthesize_plain -stages $::stages_dir {*}$args
}

# Kept modules keep the ports of the text and nothing crosses them, so that
# each can be proved alone. Every place is still built with its own timing,
# and places that come out unlike are written as variants (name$1, ..).
rename set_keep_hierarchy set_keep_hierarchy_plain
proc set_keep_hierarchy {args} {
  set_keep_hierarchy_plain {*}$args
  if {[llength $::kept_modules] > 0} {
    set_keep_hierarchy_plain -in_place {*}$::kept_modules
  }
}

source [file join [file dirname [file normalize [info script]]] synth.tcl]
