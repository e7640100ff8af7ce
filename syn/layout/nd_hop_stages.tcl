# Hop registers, placed at the two ends before global placement
# Two registers in a row have the same wire length wherever they sit between
# the pins, so the placer may put both at one end. We place the first stage
# beside the input edge and the second beside the output edge, one register a
# row, and fix them there, so the hop between them runs the die's length.

proc place_hop_stages {} {
  set inset 10.0

  set block [ord::get_db_block]
  set microns [[ord::get_db_tech] getDbUnitsPerMicron]
  set core [$block getCoreArea]

  # Registers of each stage, from the index of the flattened stage vector
  set registers [list]
  foreach inst [$block getInsts] {
    if {![string match {DFF*} [[$inst getMaster] getName]]} {
      continue
    }
    set name [string map {\\ {}} [$inst getName]]
    if {[regexp {^gen_stages\.stage_q\[(\d+)\]} $name -> bit]} {
      lappend registers [list $inst $bit]
    }
  }
  set bits [llength $registers]
  if {$bits == 0 || $bits % 2 != 0} {
    error "hop stages: $bits registers, not two stages"
  }
  set width [expr {$bits / 2}]

  # Cells placed so far (taps) by row
  set rows [lsort -command {apply {{a b} {expr {[[$a getBBox] yMin] - [[$b getBBox] yMin]}}}} [$block getRows]]
  array set taken {}
  foreach inst [$block getInsts] {
    if {[$inst isPlaced]} {
      set box [$inst getBBox]
      lappend taken([$box yMin]) [list [$box xMin] [$box xMax]]
    }
  }

  set targets [list [expr {[$core xMin] + int($inset * $microns)}] [expr {[$core xMax] - int($inset * $microns)}]]
  set placed 0
  foreach pair $registers {
    lassign $pair inst bit
    set stage [expr {$bit / $width}]
    set row [lindex $rows [expr {($bit % $width) % [llength $rows]}]]
    set row_box [$row getBBox]
    set site [[$row getSite] getWidth]
    set cell_width [[$inst getMaster] getWidth]
    set x [expr {[$row_box xMin] + (([lindex $targets $stage] - [$row_box xMin]) / $site) * $site}]
    if {$stage == 1} {
      set x [expr {$x - $cell_width}]
    }

    # Step past the cells already in the row
    set y [$row_box yMin]
    set step [expr {$stage == 0 ? $site : -$site}]
    for {set tries 0} {$tries < 1000} {incr tries} {
      set free 1
      foreach span [expr {[info exists taken($y)] ? $taken($y) : {}}] {
        lassign $span left right
        if {$x < $right && $x + $cell_width > $left} {
          set free 0
          break
        }
      }
      if {$free} {
        break
      }
      set x [expr {$x + $step}]
    }
    if {!$free} {
      error "hop stages: no free site for [$inst getName]"
    }
    lappend taken($y) [list $x [expr {$x + $cell_width}]]
    $inst setOrient [$row getOrient]
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
    $inst setDoNotTouch 1
    incr placed
  }
  puts "hop stages: $placed registers fixed, $width a stage, [expr {([lindex $targets 1] - [lindex $targets 0]) / $microns}] um apart"
}

place_hop_stages
