# Core layout constraints, times in ps

# Clock
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays
# Every port meets a register of the column or of the next core, or wiring
# only to a chip port, so the far side keeps 40 % of the period. The minimum
# of 0 takes the far side's register as launched by the same clock edge with
# no delay at all.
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

# The position ports are constants in the chip (the column ties the row and
# the top flag, the matrix the column), so they take no budget
set_input_delay -max 0 -clock clk -reference_pin $reference \
  [get_ports {core_row_i* core_col_i* is_top_i}]

# Design rules
# The load limit is 32 fF, about 180 um of wire, where synthesis has 8 fF. At
# 8 fF the repairs cut long wires into stages of about 10 um, some 130 ps per
# 100 um, and with routing up to M5 for the chip's block, the sums missed the
# clock by 272 ps at their output ports.
set_max_transition 320 [current_design]
set_max_fanout 24 [current_design]
set_max_capacitance 32 [current_design]

# Reset
# The clears are left out until the reset nets are buffered after placement,
# where the layout's reset step times them again.
set_false_path -to [all_registers -async_pins]

# Broadcast word to the region state
# The regions run on the crossing clock. The core's copy of the broadcast word
# and column enable loads on that clock, once per crossing, and the regions
# capture it at the next crossing edge, 12 cycles later. The hold check stays
# at the launching edge. The arriving word at the ports, the slot advances and
# the analog pulse reach registers that load in any cycle or at this edge, and
# the regions' fine capture registers (level_q, value_q) load in every cycle,
# so all of these keep one cycle. The lists are those of synthesis.
set word_copy [get_cells {word_q* enable_q*}]
set region_state [get_cells -hierarchical {*u_region*cfg_q* *u_region*sample_q*
  *u_region*state_q* *u_region*label_q* *u_region*tot_q* *u_region*counting_q*
  *u_region*stored_q* *u_region*lost_q* *u_region*dropped_q* *u_region*hitor_q*
  *u_region*fine_q* *u_region*stamp_low_q*}]
set_multicycle_path -setup 12 -from $word_copy -to $region_state
set_multicycle_path -hold 11 -from $word_copy -to $region_state
