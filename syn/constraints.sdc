set clk_period 2500
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

set non_clock_inputs [all_inputs -no_clocks]

# host fabric and nand channel share the clock, 40% of the cycle is outside the block
set_input_delay -max [expr {$clk_period * 0.4}] -clock clk $non_clock_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock clk $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.4}] -clock clk [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock clk [all_outputs]

# rst_n of the top is asynchronous, and its release reaches the flops only through
# grl_reset_sync. A unit laid out alone takes rst_n from that synchronizer, so there
# its recovery and removal are timed against the input delays like any other input.
if {$::env(DESIGN_NAME) eq "grl_top"} {
  set_false_path -from [get_ports rst_n]
}
