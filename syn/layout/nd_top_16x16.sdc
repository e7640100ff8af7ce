# Chip layout constraints, times in ps

# Clock
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays
# Inputs keep 60 % of the period for the chip and outputs leave it 60 % as
# well. The far side of every port (the deserializer, the serializers and the
# pixels) runs on the same clock tree, so the delays count from the clock at
# one of our registers, which carries the tree's insertion delay once it is
# built.
set input_delay_max [expr {0.4 * $clock_period}]
set input_delay_min 100
set output_delay_max [expr {0.4 * $clock_period}]
set output_delay_min 0

set inputs [list]
foreach port [all_inputs] {
  if {[get_name $port] ne "clk_i"} {
    lappend inputs $port
  }
}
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
# The reset is asserted asynchronously and released through the reset
# synchronizer, and the deserializer lock passes through a two-flop
# synchronizer, so neither has a timed path from its port. The clears are
# left out until the reset nets are buffered after placement, where the
# layout's reset step times them again.
set_false_path -from [get_ports rst_ni]
set_false_path -from [get_ports cmd_lock_i]
set_false_path -to [all_registers -async_pins]

# Broadcast word to the region state
# The regions run on the crossing clock, which pulses once per crossing. Each
# core's copy of the broadcast word and column enable loads at a crossing edge
# and is captured by its regions at the next one, 12 cycles later. The hold
# check stays at the launching edge, where the regions capture the old word.
# The arriving word, the slot advances and the analog pulse reach the regions
# from registers that can change in any cycle, and the regions' fine capture
# registers load in every cycle, so they keep one cycle. The lists are those of
# the synthesis constraints.
set word_copies [get_cells -hierarchical {*u_core*word_q* *u_core*enable_q*}]
set region_state [get_cells -hierarchical {*u_region*cfg_q* *u_region*sample_q*
  *u_region*state_q* *u_region*label_q* *u_region*tot_q* *u_region*counting_q*
  *u_region*stored_q* *u_region*lost_q* *u_region*dropped_q* *u_region*hitor_q*
  *u_region*fine_q* *u_region*stamp_low_q*}]
if {[llength $region_state] > 0} {
  set_multicycle_path -setup 12 -from $word_copies -to $region_state
  set_multicycle_path -hold 11 -from $word_copies -to $region_state
}
