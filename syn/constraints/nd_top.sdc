# Naiad-ROC chip top, times in ps as in the ASAP7 libraries

# Clock
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays
# Every port has its own minimum and maximum. Inputs keep 60 % of the period
# for the chip and outputs leave it 60 % as well.
set input_delay_max [expr {0.4 * $clock_period}]
set input_delay_min 100
set output_delay_max [expr {0.4 * $clock_period}]
set output_delay_min 0

set data_inputs [list]
foreach port [all_inputs] {
  if {[get_name $port] ne "clk_i"} {
    lappend data_inputs $port
  }
}

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# Design rules
# Synthesis buffers wide nets to these limits, so the netlist can be timed
# before placement.
set_max_transition 320 [current_design]
set_max_fanout 24 [current_design]
set_max_capacitance 8 [current_design]

# Asynchronous inputs
# The reset is asserted asynchronously and released through the reset
# synchronizer, and the deserializer locks pass through two-flop
# synchronizers, so none of them has a timed path from its port.
set_false_path -from [get_ports rst_ni]
set_false_path -from [get_ports cmd_lock_i]
set_false_path -from [get_ports merge_lock_i*]

# Reset pins
# The internal reset net is not buffered before placement, so only data pins
# are timed until then.
set_false_path -to [all_registers -async_pins]

# Broadcast word to the region state
# Each core's copy of the broadcast word and column enable loads at a crossing
# edge and is captured by its regions at the next one, 12 cycles later. The
# hold check stays at the launching edge. Where the cores are read as timing
# models, the core's own constraints hold this exception and no region
# register is seen here. The regions' fine capture registers load in every
# cycle, so they are left out of the list, as in the core's constraints.
set word_copies [get_cells -hierarchical {*u_core*word_q* *u_core*enable_q*}]
set region_state [get_cells -hierarchical {*u_region*cfg_q* *u_region*sample_q*
  *u_region*state_q* *u_region*label_q* *u_region*tot_q* *u_region*counting_q*
  *u_region*stored_q* *u_region*lost_q* *u_region*dropped_q* *u_region*hitor_q*
  *u_region*fine_q* *u_region*stamp_low_q*}]
if {[llength $region_state] > 0} {
  set_multicycle_path -setup 12 -from $word_copies -to $region_state
  set_multicycle_path -hold 11 -from $word_copies -to $region_state
}