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
set io_share [expr {$design in {vy_nbldpc vy_track} ? 0.3 : 0.2}]

set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$io_share * $clk_period}] -clock clk $inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk $inputs
set_output_delay -max [expr {$io_share * $clk_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.0 * $clk_period}] -clock clk [all_outputs]

# The reset net is not buffered before placement, so synthesis timing leaves it
# out. The layout times its release like any other input.
if {[info exists ::env(VY_DATA_ONLY)]} {
  set_false_path -from [get_ports rst_ni]
}
