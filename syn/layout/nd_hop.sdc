# Floorplan hop constraints, times in ps

# Clock
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays
# The ports stand for the registers of the hops before and after, so the far
# side keeps 40 % of the period. The minimum of 0 takes the far side's
# register as launched by the same clock edge with no delay at all.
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
# for the far side's register on the same tree.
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
# 100 um, and this hop missed the clock by 530 ps.
set_max_transition 320 [current_design]
set_max_fanout 24 [current_design]
set_max_capacitance 32 [current_design]

# Reset
# The clears are left out until the reset net is buffered after placement,
# where the layout's reset step times them again.
set_false_path -to [all_registers -async_pins]
