# Static timing of a synthesized netlist, setup at the slow corner and hold at the fast
set sta_recovery_removal_checks_enabled 1
define_corners slow fast
foreach {corner libs} [list slow $::env(VY_LIBS) fast $::env(VY_LIBS_FAST)] {
  foreach lib [regexp -all -inline {\S+} $libs] {
    read_liberty -corner $corner $lib
  }
}
foreach netlist [regexp -all -inline {\S+} $::env(VY_NETLIST)] {
  read_verilog $netlist
}
link_design $::env(VY_TOP)
read_sdc $::env(VY_ROOT)/syn/constraint.sdc

puts "VY_WNS [format %.3f [sta::worst_slack -corner slow -max]]"
puts "VY_TNS [format %.3f [sta::total_negative_slack -corner slow -max]]"
puts "VY_HOLD_WNS [format %.3f [sta::worst_slack -corner fast -min]]"
puts "VY_HOLD_TNS [format %.3f [sta::total_negative_slack -corner fast -min]]"
report_checks -corner slow -path_delay max -group_path_count 10 -format end
report_checks -corner slow -path_delay max -fields {slew cap} -digits 1
report_checks -corner fast -path_delay min -group_path_count 10 -format end
report_checks -corner fast -path_delay min -digits 1
