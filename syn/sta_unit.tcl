# Slow-corner timing of one synthesized unit or lane, out of context. Inputs
# get 30% of the cycle for the wires outside, outputs too.
source syn/liberty.tcl
if { [info exists ::env(MODELS)] } {
  foreach model $::env(MODELS) {
    read_liberty $model
  }
}
if { [info exists ::env(EXTRA_NETLISTS)] } {
  foreach netlist $::env(EXTRA_NETLISTS) {
    read_verilog $netlist
  }
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)

create_clock -name clk -period 2500 [get_ports clk]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 750 -clock clk $inputs
set_input_delay -min 125 -clock clk $inputs
set_output_delay -max 750 -clock clk [all_outputs]
set_output_delay -min 125 -clock clk [all_outputs]
set_load 2 [all_outputs]

report_checks -path_delay max -group_path_count 3 -format full
report_worst_slack -max
report_tns

source syn/cells.tcl
report_leaf_cells
