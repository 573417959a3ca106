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
