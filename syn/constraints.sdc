# One clock at 400 MHz; ASAP7 times are in picoseconds
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets: 30% of the cycle outside the block at most, 5% at least
set reset [get_ports -quiet rst_n]
set data_inputs [delete_from_list [all_inputs -no_clocks] $reset]
set_input_delay -max [expr $clk_period * 0.30] -clock clk $data_inputs
set_input_delay -min [expr $clk_period * 0.05] -clock clk $data_inputs
set_output_delay -max [expr $clk_period * 0.30] -clock clk [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock clk [all_outputs]

# The synchronous reset is timed like data once it is buffered. Lanes and
# accumulator lanes have none.
if { [llength $reset] > 0 } {
  set_input_delay -max [expr $clk_period * 0.30] -clock clk $reset
  set_input_delay -min [expr $clk_period * 0.05] -clock clk $reset
}
