# ==============================================================================
# macro_pin_tracks.tcl : macro pin columns set against the M5 tracks
# ==============================================================================

# The signal pins of fakeregfile_128x64 sit in one M4 column at the macro's
# edge, 24 nm from the ends of its M4 power straps. Where an M5 track crosses
# the outer part of that column, the router lands its vias there with patches
# towards the straps and leaves spacing faults that it cannot mend. Each placed
# macro is therefore moved sideways, by at most half a track pitch, so that the
# first M5 track inside its edge lies 38 nm in from the edge, between the pins
# and the straps.
set track_layer  M5
set track_inside 38

set block [ord::get_db_block]
set grid  [$block findTrackGrid [[ord::get_db_tech] findLayer $track_layer]]
set tracks [$grid getGridX]
if {[llength $tracks] < 2} {
  error "macro_pin_tracks.tcl: no $track_layer tracks"
}
set origin [lindex $tracks 0]
set pitch  [expr {[lindex $tracks 1] - $origin}]
set inside [expr {$track_inside * [$block getDbUnitsPerMicron] / 1000}]

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Edge that holds the signal pins
  set pins_left  {}
  set pins_right {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL" || [llength [[$iterm getMTerm] getMPins]] == 0} {
      continue
    }
    set box [$iterm getBBox]
    lappend pins_left  [$box xMin]
    lappend pins_right [$box xMax]
  }
  if {[llength $pins_left] == 0} {
    error "macro_pin_tracks.tcl: [$inst getName] has no signal pins"
  }
  set box [$inst getBBox]
  set left  [tcl::mathfunc::min {*}$pins_left]
  set right [tcl::mathfunc::max {*}$pins_right]
  if {$left == [$box xMin] && $right < [$box xMax]} {
    set edge $left
    set inward 1
  } elseif {$right == [$box xMax] && $left > [$box xMin]} {
    set edge $right
    set inward -1
  } else {
    error "macro_pin_tracks.tcl: the pins of [$inst getName] are not on one side edge"
  }

  # Shift that puts a track at the wanted place
  set want [expr {$edge + $inward * $inside}]
  set track [expr {$origin + round(double($want - $origin) / $pitch) * $pitch}]
  set shift [expr {$track - $want}]
  if {$shift != 0} {
    set status [$inst getPlacementStatus]
    lassign [$inst getLocation] x y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $shift}] $y
    $inst setPlacementStatus $status
    incr moved
  }
}
puts "macro_pin_tracks.tcl: $moved macros moved against the $track_layer tracks"
