# Slow-corner timing of one synthesized lane (RVT, SS). Lane inputs come
# from the broadcast operand registers of tmx_unpack, so they get 30% of the
# cycle for the wires; outputs go to registers of tmx_acc.
set lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO INVBUF OA SIMPLE SEQ} {
  foreach file [glob $lib/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] {
    read_liberty $file
  }
}
read_verilog $::env(NETLIST)
link_design tmx_lane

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
