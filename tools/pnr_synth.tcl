# =============================================================================
# pnr_synth.tcl : unit synthesis for layout, with stages kept
# =============================================================================

# Words: stages folder, then the words of synth.tcl

# The stages guide the equivalence check of the routed netlist. They do not
# change the netlist, so synth.tcl runs as it stands with -stages added.
set stages_dir [lindex $argv 0]
set argv [lrange $argv 1 end]

rename synthesize synthesize_plain
proc synthesize {args} {
  synthesize_plain -stages $::stages_dir {*}$args
}

source [file join [file dirname [file normalize [info script]]] synth.tcl]
