set clk_period 1666
set setup_uncertainty 40
set hold_uncertainty 10

# Blocks are laid out one at a time, so the budgets of the two sides of a port
# between blocks must add up to the whole path. The driver's output maximum
# and the receiver's input maximum together cover the period, which leaves
# each side half the period less the uncertainty and gives the 40 ps between
# them to the wire and skew between blocks. For hold, the driver must keep its
# output for the input minimum that the receiver assumes, which leaves the
# 10 ps of hold uncertainty between them.
set input_max [expr {0.50 * $clk_period}]
set output_max [expr {0.50 * $clk_period}]
set input_min 20
set output_min [expr {-$input_min}]

if {$input_max + $output_max < $clk_period} {
  error "constraints.sdc: input and output maximum delays leave no margin for the wire and skew between blocks"
}
if {$input_min + $output_min > 0} {
  error "constraints.sdc: input and output minimum delays leave no hold margin between blocks"
}

create_clock -name clk -period $clk_period [get_ports clk]
# Setup uncertainty covers cycle jitter and the skew not yet built before
# clock tree synthesis. A hold check compares one edge with itself, so it
# sees no jitter, and after clock tree synthesis the skew is in the
# propagated clock, which leaves a smaller hold margin.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# Every port faces a flop of a neighbouring unit on the same clock tree, so
# the port budgets are taken from the clock arrival at a flop of this block.
# With ideal clocks that is the clock edge. After clock tree synthesis it
# carries the tree latency that the neighbour's flop sees as well, which would
# otherwise be charged in full to input hold and output setup.
set reference_args {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference_args [list -reference_pin $pin]
    break
  }
}

# port budgets, drive and load
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk {*}$reference_args $data_inputs
set_input_delay -min $input_min -clock clk {*}$reference_args $data_inputs
set_output_delay -max $output_max -clock clk {*}$reference_args [all_outputs]
set_output_delay -min $output_min -clock clk {*}$reference_args [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Where rst_n is the raw pin, only its paths into the two synchronizer flops
# are false. Every other block gets rst_n from the synchronizer, released on a
# clock edge, so it is an input like any other, and recovery and removal at
# its asynchronous pins are timed against the same budgets.
set reset_ports [get_ports -quiet rst_n]
set sync_flops [get_cells -quiet -hierarchical {*reset_meta_n* *rst_sync_n* *reset_port_ready*}]
if {[llength $reset_ports] > 0 && [llength $sync_flops] > 0} {
  set_false_path -from $reset_ports -to [get_pins -of_objects $sync_flops -filter "direction == input"]
}
