# 425 MHz, times in picoseconds
set clk_period 2353
set clk_port [get_ports clk_i]
create_clock -name clk -period $clk_period $clk_port

# The ports of a whole block meet the board and keep 30 % of the period each way.
# A unit placed alone meets the flops of its neighbouring units, and the timing of
# the whole design in make synth times every path that crosses a unit boundary, so
# a unit's ports keep 20 % each way and a path through the unit keeps 60 %.
set design vy_nbldpc
foreach var {DESIGN_NAME VY_TOP} {
  if {[info exists ::env($var)]} {
    set design $::env($var)
  }
}
set whole_block [expr {$design in {vy_nbldpc vy_track}}]
set io_share [expr {$whole_block ? 0.3 : 0.2}]

# A unit's ports are driven and captured by flops on the design's clock tree, so they
# are timed against a virtual clock that arrives with that tree rather than with the
# port. The CTS reports put the tree 204 to 359 ps after the port at WC, and the
# routed timing of the same trees 100 to 160 ps after it at BC. One source latency has
# to serve both corners, so it sits between them. An input at the 5 % minimum share
# then still arrives after the WC tree, and an output launched on the BC tree still
# meets its hold. The latency is a source latency, because the flow drops any other kind on
# a virtual clock once the tree is built.
set tree_latency 155
if {$whole_block} {
  set io_clock clk
} else {
  # Synthesis timing has no tree, so there the port clock is ideal as well
  create_clock -name clk_ports -period $clk_period
  if {![info exists ::env(VY_DATA_ONLY)]} {
    set_clock_latency -source $tree_latency [get_clocks clk_ports]
  }
  set io_clock clk_ports
}

set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$io_share * $clk_period}] -clock $io_clock $inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock $io_clock $inputs
set_output_delay -max [expr {$io_share * $clk_period}] -clock $io_clock [all_outputs]
set_output_delay -min [expr {0.0 * $clk_period}] -clock $io_clock [all_outputs]

# The reset net is not buffered before placement, so synthesis timing leaves it
# out. The layout times its release like any other input.
if {[info exists ::env(VY_DATA_ONLY)]} {
  set_false_path -from [get_ports rst_ni]
}
