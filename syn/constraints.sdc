set clk_period 1666
set input_max [expr {0.30 * $clk_period}]
set input_min 20
set output_max [expr {0.30 * $clk_period}]
set output_min 20

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# port budgets
set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# rst_n is asserted asynchronously and released through pg_reset_sync, so no
# path from the port is timed
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
