# Timing of a synthesized block with laypnr's timer, setup at the slow corner
# (WC) and hold at the fast one (BC), with ideal clocks and no wire
# parasitics. Settings come from the environment (tools/synth.mk sets them):
#   TIMING_TOP       top module
#   TIMING_NETLISTS  netlists of the block and of the blocks inside it
#   TIMING_LIBS_WC, TIMING_LIBS_BC      cell libraries of the two corners
#   TIMING_MODELS_WC, TIMING_MODELS_BC  timing models of blocks inside it
#   TIMING_SDC       constraints
#   TIMING_OUT       folder for the reports
#   TIMING_MODEL     1 to write the block's own timing models
#   TIMING_CHECKS    1 for the report of the broadcast exception

proc setting {name {default ""}} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return $default
}

set top [setting TIMING_TOP]
set out [setting TIMING_OUT]
file mkdir $out

define_corners WC BC
foreach corner {WC BC} {
  foreach library [concat [setting TIMING_LIBS_$corner] [setting TIMING_MODELS_$corner]] {
    read_liberty -corner $corner $library
  }
}
foreach netlist [setting TIMING_NETLISTS] {
  read_verilog $netlist
}
link_design $top
read_sdc [setting TIMING_SDC]

# Worst slacks and paths
# find_timing_paths gives the worst path of each path group, clock and
# asynchronous (recovery and removal) apart, in no order of slack
set channel [open $out/slack.rpt w]
foreach {kind corner} {max WC min BC} {
  set paths [find_timing_paths -path_delay $kind -scenes $corner -group_path_count 1]
  if {[llength $paths] == 0} {
    puts $channel "$kind $corner none"
  } else {
    set worst [get_property [lindex $paths 0] slack]
    foreach path $paths {
      set worst [expr {min($worst, [get_property $path slack])}]
    }
    puts $channel "$kind $corner [format %.1f $worst]"
  }
}
close $channel

report_checks -path_delay max -scenes WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $out/setup_wc.rpt
report_checks -path_delay min -scenes BC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $out/hold_bc.rpt
report_checks -path_delay max -scenes WC -group_path_count 1000 -format end -digits 1 \
  > $out/setup_wc_ends.rpt
report_checks -path_delay min -scenes BC -group_path_count 1000 -format end -digits 1 \
  > $out/hold_bc_ends.rpt

# Clock gates and what drives their enables
# A start is an input port or a register. Bits of one word are counted together.
set channel [open $out/clock_gates.rpt w]
foreach gate [get_cells -hierarchical * -filter "ref_name =~ ICG*"] {
  set name [get_full_name $gate]
  set starts [list]
  foreach start [get_fanin -to [get_pins $name/ENA] -startpoints_only] {
    set start_name [get_full_name $start]
    regsub {/[^/]*$} $start_name "" start_name
    regsub {\$.*$} $start_name "" start_name
    regsub -all {\[[0-9]+\]} $start_name {[*]} start_name
    lappend starts $start_name
  }
  set clocks [list]
  foreach start [get_fanin -to [get_pins $name/CLK] -startpoints_only] {
    lappend clocks [get_full_name $start]
  }
  puts $channel "gate $name ([get_property $gate ref_name])"
  puts $channel "  clock from: [lsort -unique $clocks]"
  set counts [dict create]
  foreach start $starts {
    dict incr counts $start
  }
  puts $channel "  enable from [llength $starts] starts:"
  foreach start [lsort [dict keys $counts]] {
    puts $channel "    [dict get $counts $start] $start"
  }
}
close $channel

# Broadcast exception
# Each word copy register that starts a relaxed path is listed with the count
# of region registers it reaches, then each region register it reaches with
# the start of its latest path. The worst one-cycle paths follow apart.
proc cell_of {pin} {
  regsub {/[^/]*$} [get_full_name $pin] "" name
  return $name
}

if {[setting TIMING_CHECKS] == 1} {
  set region_state [get_cells -hierarchical *u_region*]
  set word_copy [get_cells {word_q* enable_q*}]
  set channel [open $out/multicycle.rpt w]
  puts $channel "region registers: [llength $region_state]"
  puts $channel "word copy registers: [llength $word_copy]"

  set starts [list]
  foreach register $word_copy {
    set paths [find_timing_paths -path_delay max -scenes WC -from $register -to $region_state \
      -group_path_count 100000 -endpoint_path_count 1]
    if {[llength $paths] > 0} {
      lappend starts [list [get_full_name $register] [llength $paths]]
    }
  }
  puts $channel "start points: [llength $starts]"
  foreach start $starts {
    puts $channel "  [lindex $start 0] reaches [lindex $start 1]"
  }

  set paths [find_timing_paths -path_delay max -scenes WC -from $word_copy -to $region_state \
    -group_path_count 100000 -endpoint_path_count 1]
  puts $channel "end points: [llength $paths]"
  puts $channel "  end start required arrival slack"
  foreach path $paths {
    set slack [get_property $path slack]
    puts $channel [format "%s %s %.1f %.1f %.1f (%s)" [cell_of [get_property $path endpoint]] \
      [cell_of [get_property $path startpoint]] [get_property $path required] \
      [get_property $path arrival] $slack [expr {$slack < 0 ? "VIOLATED" : "MET"}]]
  }
  close $channel

  report_checks -path_delay max -scenes WC -from $word_copy -to $region_state \
    -group_path_count 1 -digits 1 > $out/multicycle_worst.rpt
  report_checks -path_delay max -scenes WC -to $region_state -group_path_count 1 \
    -digits 1 >> $out/multicycle_worst.rpt
  report_checks -path_delay max -scenes WC -from [get_ports bcast_i*] \
    -group_path_count 5 -format end -digits 1 > $out/broadcast_other.rpt
  report_checks -path_delay max -scenes WC -from $word_copy -group_path_count 5 \
    -format end -digits 1 >> $out/broadcast_other.rpt
  report_checks -path_delay max -scenes WC -from [get_cells -hierarchical *pending_q*] \
    -to $region_state -group_path_count 5 -format end -digits 1 > $out/one_cycle_into_regions.rpt
}

# Timing models of the block for the level above
if {[setting TIMING_MODEL] == 1} {
  foreach corner {WC BC} {
    write_timing_model -corner $corner -library_name ${top}_$corner -cell_name $top \
      $out/${top}_$corner.lib
  }
}
