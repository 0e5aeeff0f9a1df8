set clk_period 2500
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]

# host fabric and nand channel share the clock; budget 40% of the cycle outside
set_input_delay -max [expr $clk_period * 0.4] -clock clk $data_inputs
set_input_delay -min [expr $clk_period * 0.05] -clock clk $data_inputs
set_output_delay -max [expr $clk_period * 0.4] -clock clk [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock clk [all_outputs]

# the reset is released through the block's own synchronizer
set_false_path -from [get_ports rst_n]
