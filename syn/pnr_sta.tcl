# Sign-off figures of a finished layout: slack per corner and unrouted nets
source $::env(SCRIPTS_DIR)/load.tcl
set sta_recovery_removal_checks_enabled 1
load_design 6_final.odb 6_final.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  puts "VY_PARASITICS spef"
} else {
  estimate_parasitics -placement
  puts "VY_PARASITICS placement"
}
set_propagated_clock [all_clocks]

# Recovery and removal of rst_ni at the flops' clear pins are the group asynchronous
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts "VY_CORNER $corner $check"
    report_checks -corner $corner -path_delay $delay -format slack_only -digits 1
    puts "VY_PATH $corner $check"
    report_checks -corner $corner -path_delay $delay -fields {fanout cap slew} -digits 1
  }
  foreach {check delay} {recovery max removal min} {
    puts "VY_CORNER $corner $check"
    report_checks -corner $corner -path_delay $delay -path_group asynchronous \
      -format slack_only -digits 1
    puts "VY_PATH $corner $check"
    report_checks -corner $corner -path_delay $delay -path_group asynchronous \
      -fields {fanout cap slew} -digits 1
  }
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] == "POWER" || [$net getSigType] == "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts "VY_UNROUTED $unrouted"
puts "VY_CELLS [llength [[ord::get_db_block] getInsts]]"

# A unit without a flop that clears asynchronously has no recovery or removal path
set async_flops 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[string match "DFFASR*" [[$inst getMaster] getName]]} {
    incr async_flops
  }
}
puts "VY_ASYNC_FLOPS $async_flops"
