# ==============================================================================
# synth.tcl : gatesyn synthesis of one build with unit reports
# ==============================================================================

# ------------------------------------------------------------------------------
# Arguments
# ------------------------------------------------------------------------------
set settings [dict create -top "" -list "" -sdc "" -out "" -reset "" -threads 1]
set libraries {}
set dont_use {}

if {[llength $argv] % 2 != 0} {
  error "synth.tcl: options come in pairs: $argv"
}
foreach {flag value} $argv {
  switch -- $flag {
    -lib      { lappend libraries $value }
    -dont_use { lappend dont_use $value }
    -top - -list - -sdc - -out - -reset - -threads { dict set settings $flag $value }
    default   { error "synth.tcl: unknown option $flag" }
  }
}
dict for {flag value} $settings {
  if {$value eq ""} {
    error "synth.tcl: $flag is required"
  }
}
if {[llength $libraries] == 0} {
  error "synth.tcl: no -lib given"
}

# ------------------------------------------------------------------------------
# File list
# ------------------------------------------------------------------------------
# Reads the words of a simulator file list: sources, -f and -F lists,
# +incdir+, -I, +define+, -D and -G. Any other option stops the run, because
# a word left out would build another design.
proc read_file_list {path base sources_var includes_var defines_var parameters_var} {
  upvar $sources_var sources $includes_var includes $defines_var defines $parameters_var parameters
  if {![file isfile $path]} {
    error "synth.tcl: file list $path is missing"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all -line {(//|#).*$} $text "" text
  set words [regexp -all -inline {\S+} $text]

  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    switch -glob -- $word {
      -f - -F {
        incr index
        set nested [lindex $words $index]
        if {$word eq "-F"} {
          set nested [file join [file dirname $path] $nested]
          read_file_list $nested [file dirname $nested] sources includes defines parameters
        } else {
          read_file_list $nested $base sources includes defines parameters
        }
      }
      +incdir+* {
        foreach folder [lrange [split $word +] 2 end] {
          if {$folder ne ""} { lappend includes $folder }
        }
      }
      +define+* {
        foreach definition [lrange [split $word +] 2 end] {
          if {$definition ne ""} { lappend defines $definition }
        }
      }
      -I   { incr index; lappend includes [lindex $words $index] }
      -I*  { lappend includes [string range $word 2 end] }
      -D   { incr index; lappend defines [lindex $words $index] }
      -D*  { lappend defines [string range $word 2 end] }
      -G   { incr index; lappend parameters [lindex $words $index] }
      -G*  { lappend parameters [string range $word 2 end] }
      -* - +* {
        error "synth.tcl: $path: option $word is not read by this script"
      }
      default {
        lappend sources $word
      }
    }
  }
}

set sources {}
set includes {}
set defines {}
set parameters {}
read_file_list [dict get $settings -list] . sources includes defines parameters
if {[llength $sources] == 0} {
  error "synth.tcl: [dict get $settings -list] names no source"
}

set read_options [list -top [dict get $settings -top]]
foreach folder $includes       { lappend read_options -include $folder }
foreach definition $defines    { lappend read_options -define $definition }
foreach parameter $parameters  { lappend read_options -parameter $parameter }

# ------------------------------------------------------------------------------
# Libraries and settings
# ------------------------------------------------------------------------------
foreach library $libraries {
  read_liberty $library
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}
set_thread_count [dict get $settings -threads]

# Units keep their borders so that cells and paths can be charged to them.
# Logic is still optimized across the borders.
set_keep_hierarchy -all -across
set_reset_inputs [dict get $settings -reset]
set_design_rules -same_polarity

read_rtl {*}$read_options {*}$sources
read_sdc [dict get $settings -sdc]

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------
synthesize

# ------------------------------------------------------------------------------
# Reports and netlist
# ------------------------------------------------------------------------------
set out [dict get $settings -out]
set top [dict get $settings -top]

report_results                                 > $out/results.txt
report_checks -path_count 1000000 -format end  > $out/endpoints.txt
report_checks -path_count 20                   > $out/paths.txt
report_cell_usage                              > $out/cells.txt
report_memories                                > $out/memories.txt
write_netlist -flat -paths $out/$top.v
