# Periphery layout constraints at 10 columns, times in ps

# Clock
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays
# The matrix ports meet registers at the column bottoms or wiring to chip
# ports, so the far side keeps 40 % of the period, as do the chip ports. The
# minimum of 0 takes the far side's register as launched by the same clock
# edge with no delay at all.
set input_delay_max [expr {0.4 * $clock_period}]
set input_delay_min 0
set output_delay_max [expr {0.4 * $clock_period}]
set output_delay_min 0

set inputs [list]
foreach port [all_inputs] {
  if {[get_name $port] ne "clk_i"} {
    lappend inputs $port
  }
}

# The delays count from the clock at one of our own registers, which stands
# for the far side's register on the same tree. Once the tree is built, both
# sides then carry its insertion delay, which the clock port alone does not.
set reference [lindex [all_registers -clock_pins] 0]

set_input_delay -max $input_delay_max -clock clk -reference_pin $reference $inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $reference $inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $reference [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]

# Design rules
# The load limit is 32 fF, about 180 um of wire, where synthesis has 8 fF. At
# 8 fF the repairs cut long wires into stages of about 10 um, some 130 ps per
# 100 um, and the floorplan hop of 2 mm missed the clock by 530 ps.
set_max_transition 320 [current_design]
set_max_fanout 24 [current_design]
set_max_capacitance 32 [current_design]

# Reset and asynchronous inputs
# The clears are left out until the reset nets are buffered after placement,
# where the layout's reset step times them again. The deserializer lock
# passes through a two-flop synchronizer, so it has no timed path.
set_false_path -to [all_registers -async_pins]
set_false_path -from [get_ports cmd_lock_i]
