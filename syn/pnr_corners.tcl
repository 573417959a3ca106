# Worst setup and hold slack of a finished layout at each corner of the flow,
# on the extracted parasitics of its final report. Run through the flow's own
# loader: make -f $FLOW_HOME/Makefile ... run RUN_SCRIPT=syn/pnr_corners.tcl
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
foreach corner {WC BC} {
  puts "corner $corner setup"
  report_checks -path_delay max -scenes $corner -format slack_only -digits 1
  puts "corner $corner hold"
  report_checks -path_delay min -scenes $corner -format slack_only -digits 1
}

# Signal nets of two or more pins that have no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
    if { $unrouted <= 10 } {
      puts "unrouted net [$net getName]"
    }
  }
}
puts "unrouted nets $unrouted"
