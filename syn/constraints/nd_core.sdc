# Core block of the matrix, times in ps as in the ASAP7 libraries

# Clock
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
# The pixel ports reach chip ports through wiring only, so they keep the
# chip's 40 % budgets. Every other port meets a register of the column or of
# the next core, which gets the rest of the period.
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

# The core's position ports are constants in the chip (the column ties the
# row and the top flag, the matrix the column), so they take no budget
set_input_delay -max 0 -clock clk [get_ports {core_row_i* core_col_i* is_top_i}]
set_load 2 [all_outputs]

# Design rules
# Synthesis buffers wide nets to these limits, so the netlist can be timed
# before placement.
set_max_transition 320 [current_design]
set_max_fanout 24 [current_design]
set_max_capacitance 8 [current_design]

# Reset
# The reset net is not buffered before placement, so no path from it is timed
# here. Besides the clears, it holds the three clock gates open in reset, and
# the core's layout times those enable paths from the port with the others.
set_false_path -from [get_ports rst_ni]

# Broadcast word to the region state
# The regions run on the crossing clock. The core's own copy of the broadcast
# word and column enable loads on that clock, once per crossing, and the
# regions capture it at the next crossing edge, 12 cycles later. The hold check
# stays at the launching edge. The arriving word at the ports, the slot
# advances and the analog pulse reach registers that load in any cycle or at
# this edge, so they keep one cycle. The fine capture registers of the regions
# (level_q, value_q) load in every cycle from a level that the word forces, so
# they are left out of the list and keep one cycle too.
set word_copy [get_cells {word_q* enable_q*}]
set region_state [get_cells -hierarchical {*u_region*cfg_q* *u_region*sample_q*
  *u_region*state_q* *u_region*label_q* *u_region*tot_q* *u_region*counting_q*
  *u_region*stored_q* *u_region*lost_q* *u_region*dropped_q* *u_region*hitor_q*
  *u_region*fine_q* *u_region*stamp_low_q*}]
set_multicycle_path -setup 12 -from $word_copy -to $region_state
set_multicycle_path -hold 11 -from $word_copy -to $region_state
