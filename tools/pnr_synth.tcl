# ==============================================================================
# pnr_synth.tcl : synthesis for layout with equivalence stages
# ==============================================================================

# Takes -stages DIR ahead of the options of synth.tcl. The stages guide
# eqcheck and leave the netlist as synth.tcl writes it.
if {[lindex $argv 0] ne "-stages" || [llength $argv] < 2} {
  error "pnr_synth.tcl: -stages DIR must come first"
}
set stages_dir [lindex $argv 1]
set argv [lrange $argv 2 end]
file mkdir $stages_dir

rename synthesize synthesize_without_stages
proc synthesize {args} {
  synthesize_without_stages {*}$args -stages $::stages_dir
}

source [file join [file dirname [info script]] synth.tcl]
