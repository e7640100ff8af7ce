# Column block of the matrix, times in ps as in the ASAP7 libraries

# Clock
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
# The pixel ports reach chip ports through wiring only, and the end-of-column
# and readback ports meet the periphery, so every port keeps 40 % of the period
# for the far side.
set input_delay_max [expr {0.4 * $clock_period}]
set output_delay_max [expr {0.4 * $clock_period}]

set data_inputs [list]
foreach port [all_inputs] {
  if {[get_name $port] ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# The matrix ties the column number to a constant, so it takes no budget
set_input_delay -max 0 -clock clk [get_ports core_col_i*]
set_load 2 [all_outputs]

# Design rules
# Synthesis buffers wide nets to these limits, so the netlist can be timed
# before placement.
set_max_transition 320 [current_design]
set_max_fanout 24 [current_design]
set_max_capacitance 8 [current_design]

# Reset
# rst_ni comes from the periphery's release register at the column foot and
# keeps the same budget as the other ports. Besides clearing every release
# register, it is the data input of the first hop's release register and of
# the first stage of the two release pipes that start at the foot, and these
# data pins are timed like any other. Synthesis may tie such an input high,
# because the clear holds the register low whenever rst_ni is, and then only
# the clear below is left to time.
set_input_delay -max $input_delay_max -clock clk [get_ports rst_ni]
set_input_delay -min 0 -clock clk [get_ports rst_ni]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_ni]

# Broadcast and reset hops
# The hop registers climb the column one group of cores at a time, and each
# group pads its feed where it is placed. A group's first pad register holds
# the same value as the next hop register up, and the reset releases of all
# groups and cores are equal, so synthesis would join them into registers far
# from the cores they feed. Every hop, pad and release register is kept apart.
set_dont_touch [get_cells {hop_feed* hop_release*}]
set_dont_touch [get_cells -hierarchical {*u_feed_pad* *u_release_pad* *u_core_release* *u_foot_release* *u_sum_pad*}]

# Reset release
# The release moves from hop to hop and through the pads as data, which is
# timed here. The release registers also drive the clears of the cores and
# the foot, and layout times those clears once it has buffered their nets.
# Four registers take a high input in the cycle that rst_ni rises: the
# first hop's release, 2 mm up the column, the first stage of each release
# pipe that starts at the foot, and the first release of the bottom group's
# feed pad. A late clear of any other register leaves it at the low value it
# takes anyway, but these four must leave reset on the same edge as the rest
# of the chip, so their clears from rst_ni are timed within one cycle here.
set groups 0
foreach pin [all_registers -async_pins] {
  if {[regexp {gen_group_feed\\?\[([0-9]+)\\?\]} [get_full_name $pin] match group]} {
    set groups [expr {max($groups, $group + 1)}]
  }
}

# Names match with or without escapes, and with either hierarchy separator
set first_releases [join [string map [list @ [expr {$groups - 1}]] {
  {hop_release\[1\]}
  {u_foot_release.gen_stages.stage_q\[1\]}
  {gen_group_feed\[@\].u_release_pad.gen_stages.stage_q\[1\]}
  {gen_group_feed\[@\].u_feed_pad.gen_stages.gen_carried.release_q\[1\]}
}] |]
set root_clears [list]
set late_clears [list]
foreach pin [all_registers -async_pins] {
  set name [string map {\\ {}} [get_full_name $pin]]
  if {[regexp "(^|\[./\])($first_releases)" $name]} {
    lappend root_clears $pin
  } else {
    lappend late_clears $pin
  }
}
puts "column reset: [llength $root_clears] clear pins timed within one cycle, [llength $late_clears] left to layout"
set_false_path -to $late_clears
