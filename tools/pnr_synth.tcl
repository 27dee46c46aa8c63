# ==============================================================================
# pnr_synth.tcl : synthesis for layout with equivalence stages
# ==============================================================================

# Takes -stages DIR ahead of the options of synth.tcl, then -units LIST where
# the unit modules are not those of slr_top. The stages guide eqcheck and
# leave the netlist as synth.tcl writes it.
if {[lindex $argv 0] ne "-stages" || [llength $argv] < 2} {
  error "pnr_synth.tcl: -stages DIR must come first"
}
set stages_dir [lindex $argv 1]
set argv [lrange $argv 2 end]
file mkdir $stages_dir

# ------------------------------------------------------------------------------
# Unit borders
# ------------------------------------------------------------------------------
# The units keep the ports of their text and no logic crosses them, so that
# each unit of the netlist can be proved alone against its RTL module. The
# whole design is too large for one proof.
set unit_modules {
  slr_rst_sync slr_capture slr_accum slr_gain slr_mfilt
  slr_surf slr_bottom slr_range slr_regs
}
if {[lindex $argv 0] eq "-units"} {
  if {[llength $argv] < 2 || [llength [lindex $argv 1]] == 0} {
    error "pnr_synth.tcl: -units needs a list of modules"
  }
  set unit_modules [lindex $argv 1]
  set argv [lrange $argv 2 end]
}

rename read_rtl read_rtl_without_units
proc read_rtl {args} {
  set_keep_hierarchy -in_place {*}$::unit_modules
  read_rtl_without_units {*}$args
}

rename synthesize synthesize_without_stages
proc synthesize {args} {
  synthesize_without_stages {*}$args -stages $::stages_dir
}

# The hierarchical netlist beside the flat one gives the ports of each unit
# instance, by which the units are cut out of the flat netlists.
rename write_netlist write_netlist_flat
proc write_netlist {args} {
  write_netlist_flat {*}$args
  set path [lindex $args end]
  write_netlist_flat [file rootname $path].hier.v
}

source [file join [file dirname [info script]] synth.tcl]
