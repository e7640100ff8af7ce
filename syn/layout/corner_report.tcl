# Figures of each corner and routing, after the flow's final report

set figures $::env(REPORTS_DIR)/6_corners.rpt
set paths $::env(REPORTS_DIR)/6_corner_paths.rpt
close [open $figures w]
close [open $paths w]

proc note {file text} {
  set channel [open $file a]
  puts $channel $text
  close $channel
}

foreach corner $::env(CORNERS) {
  note $figures "corner $corner"
  report_worst_slack -max -corner $corner -digits 1 >> $figures
  report_worst_slack -min -corner $corner -digits 1 >> $figures
  report_tns -corner $corner -digits 1 >> $figures
  report_clock_skew -setup -corner $corner -digits 1 >> $figures
  report_clock_skew -hold -corner $corner -digits 1 >> $figures
  report_power -corner $corner >> $figures

  note $paths "corner $corner, setup"
  report_checks -path_delay max -corner $corner -group_path_count 10 \
    -endpoint_path_count 1 -fields {cap slew fanout} -digits 1 >> $paths
  note $paths "corner $corner, hold"
  report_checks -path_delay min -corner $corner -group_path_count 10 \
    -endpoint_path_count 1 -digits 1 >> $paths
}

# Signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
note $figures "signal nets $signal_nets"
note $figures "unrouted nets $unrouted"
