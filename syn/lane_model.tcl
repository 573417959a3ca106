# Liberty timing model of one synthesized lane, for timing the whole
# shipped build with the lanes as blocks
source syn/liberty.tcl
read_verilog $::env(NETLIST)
link_design tmx_lane

create_clock -name clk -period 2500 [get_ports clk]
set_load 2 [all_outputs]

write_timing_model -library_name tmx_lane_model -cell_name tmx_lane $::env(MODEL)
