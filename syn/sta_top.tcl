# Slow-corner timing of a whole build, stitched from the netlists of its
# separately synthesized blocks. MODELS lists Liberty models that stand in
# for blocks whose netlist is left out.
source syn/liberty.tcl
foreach model $::env(MODELS) {
  read_liberty $model
}
foreach netlist $::env(NETLISTS) {
  read_verilog $netlist
}
link_design tmx_top

read_sdc syn/constraints.sdc
set_load 2 [all_outputs]

report_checks -path_delay max -group_path_count 5 -format full
report_worst_slack -max
report_tns

# Worst paths into and out of the lanes
set lanes [get_cells -hierarchical -filter "ref_name == tmx_lane" *]
puts "lane inputs"
report_checks -path_delay max -through [get_pins -of_objects $lanes -filter "direction == input"]
puts "lane outputs"
report_checks -path_delay max -through [get_pins -of_objects $lanes -filter "direction == output"]

source syn/cells.tcl
report_leaf_cells
foreach model $::env(MODELS) {
  set cell [file rootname [file tail $model]]
  puts "model instances $cell [llength [get_cells -hierarchical -filter "ref_name == $cell" *]]"
}
