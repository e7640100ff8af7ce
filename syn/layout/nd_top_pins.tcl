# Chip pin edges
# The chip side (clock, reset, chip ID, command and lanes) is on the bottom
# edge, under the periphery. The pixel ports are placed freely.

set bottom_ports [list]
foreach pattern {clk_i rst_ni chip_id_i* cmd_* lane_*} {
  foreach port [get_ports -quiet $pattern] {
    lappend bottom_ports [get_name $port]
  }
}
set_io_pin_constraint -pin_names $bottom_ports -region bottom:*
