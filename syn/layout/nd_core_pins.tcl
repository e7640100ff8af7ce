# Core pin edges
# The column chain enters from the core above and leaves towards the
# periphery, which also sends the clock, reset, broadcast and enables. The
# pixel ports face the pixels on both sides.

proc port_names {patterns} {
  set names [list]
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      lappend names [get_name $port]
    }
  }
  return $names
}

set top_ports [port_names {in_valid_i in_ready_o in_item_i*}]
set left_ports [port_names {disc_i* inject_o*}]
set right_ports [port_names {trim_o*}]
set bottom_ports [list]
foreach port [get_ports *] {
  set name [get_name $port]
  if {$name ni $top_ports && $name ni $left_ports && $name ni $right_ports} {
    lappend bottom_ports $name
  }
}

set_io_pin_constraint -pin_names $top_ports -region top:*
set_io_pin_constraint -pin_names $left_ports -region left:*
set_io_pin_constraint -pin_names $right_ports -region right:*
set_io_pin_constraint -pin_names $bottom_ports -region bottom:*
