# 425 MHz, times in picoseconds
set clk_period 2353
set clk_port [get_ports clk_i]
create_clock -name clk -period $clk_period $clk_port

set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk $inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk $inputs
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.0 * $clk_period}] -clock clk [all_outputs]

# The reset net is not buffered before placement, so synthesis timing leaves it
# out. The layout times its release like any other input.
if {[info exists ::env(VY_DATA_ONLY)]} {
  set_false_path -from [get_ports rst_ni]
}
