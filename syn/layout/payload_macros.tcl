# Payload buffer macros, placed in one row before the macro placer
# The macros stand in pairs back to back (R0 and MY), so that every pin edge
# faces a channel of PAYLOAD_CHANNEL um between pairs, which the logic reaches
# from above and below. PAYLOAD_X is the middle of the row and PAYLOAD_Y its
# bottom, both in um.
#
# Each macro has its pins on one long edge, 0.024 um squares on M4 whose
# neighbours on that layer are the macro's own supply bars, 0.024 um inside
# the edge. A via from M5 onto such a pin needs more M4 than the pin has, and
# the router put that metal inside the macro, where it shorted the supply
# bars (some 1,970 violations that no iteration removed). A keep-out on V4
# over the pin edge makes the router reach every pin on M4 from the channel,
# and then it routes clean. The macro corners sit on the M4 and M5 tracks
# and on the rows (multiples of 0.048 um and 2.16 um), so every pin is on a
# track.

proc place_payload_macros {} {
  set block [ord::get_db_block]
  set microns [[ord::get_db_tech] getDbUnitsPerMicron]
  set via_layer [[ord::get_db_tech] findLayer V4]
  set channel $::env(PAYLOAD_CHANNEL)
  set track 0.048
  set row_step 2.16

  set names [list]
  foreach inst [$block getInsts] {
    if {[string match fakeregfile* [[$inst getMaster] getName]]} {
      lappend names [$inst getName]
    }
  }
  set names [lsort -dictionary $names]
  if {[llength $names] == 0} {
    error "payload macros: no register file macros found"
  }
  set master [[$block findInst [lindex $names 0]] getMaster]
  set width [expr {double([$master getWidth]) / $microns}]

  set pairs [expr {([llength $names] + 1) / 2}]
  set row_width [expr {$pairs * 2 * $width + ($pairs - 1) * $channel}]
  set left [expr {$::env(PAYLOAD_X) - $row_width / 2}]
  set y [expr {round($::env(PAYLOAD_Y) / $row_step) * $row_step}]

  # Pin keep-out: 0.06 um outside the edge to 0.1 um inside it
  set reach [expr {int(round(0.06 * $microns))}]
  set inside [expr {int(round(0.1 * $microns))}]

  set index 0
  foreach name $names {
    set pair [expr {$index / 2}]
    set x [expr {round(($left + $pair * (2 * $width + $channel)) / $track) * $track}]
    if {$index % 2 == 0} {
      set orientation R0
    } else {
      set x [expr {(ceil(($x + $width) / $track - 1e-6) + 1) * $track}]
      set orientation MY
    }
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation -exact

    set box [[$block findInst $name] getBBox]
    if {$orientation eq "R0"} {
      set keep_left [expr {[$box xMin] - $reach}]
      set keep_right [expr {[$box xMin] + $inside}]
    } else {
      set keep_left [expr {[$box xMax] - $inside}]
      set keep_right [expr {[$box xMax] + $reach}]
    }
    odb::dbObstruction_create $block $via_layer $keep_left [$box yMin] $keep_right [$box yMax]
    incr index
  }
  puts "payload macros: [llength $names] placed in $pairs pairs from x = [format %.3f $left] um at y = [format %.2f $y] um"
}

place_payload_macros
