# 425 MHz, times in picoseconds
set clk_period 2353
set clk_port [get_ports clk_i]
create_clock -name clk -period $clk_period $clk_port

# Data ports only: the reset tree is not built before placement
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] != "rst_ni"} {
    lappend data_inputs $port
  }
}
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk $data_inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk $data_inputs
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.0 * $clk_period}] -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]
