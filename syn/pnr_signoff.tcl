# Sign-off figures of a routed unit, run by the flow's run target

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Worst paths by corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 1 -format json \
      > $::env(REPORTS_DIR)/7_signoff_${corner}_${delay}.json
  }
}

# Unrouted signal nets
set unrouted 0
set nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set out [open $::env(REPORTS_DIR)/7_signoff_nets.txt w]
puts $out "signal nets $nets"
puts $out "unrouted nets $unrouted"
close $out
