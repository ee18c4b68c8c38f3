# Static timing of a synthesized netlist at the slow corner, data paths only
set libs [regexp -all -inline {\S+} $::env(VY_LIBS)]
foreach lib $libs {
  read_liberty $lib
}
foreach netlist [regexp -all -inline {\S+} $::env(VY_NETLIST)] {
  read_verilog $netlist
}
link_design $::env(VY_TOP)
read_sdc $::env(VY_ROOT)/syn/constraint.sdc

puts "VY_WNS [sta::format_time [sta::worst_slack_cmd max] 3]"
puts "VY_TNS [sta::format_time [sta::total_negative_slack_cmd max] 3]"
puts "VY_HOLD_WNS [sta::format_time [sta::worst_slack_cmd min] 3]"
report_checks -path_delay max -group_path_count 10 -format end
report_checks -path_delay max -fields {slew cap} -digits 1
report_checks -path_delay min -digits 1
