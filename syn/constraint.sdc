# One 96 MHz clock. Inputs and outputs get separate minimum and maximum
# delays; pps is asynchronous and goes through the synchronizer wrapper.
set clk_period 10.416
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.2 [get_clocks clk]

set data_in [delete_from_list [all_inputs] [get_ports {clk rst_n pps}]]
set_input_delay -max [expr {0.4 * $clk_period}] -clock clk $data_in
set_input_delay -min 0.3 -clock clk $data_in
set_output_delay -max [expr {0.4 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 0.3 -clock clk [all_outputs]

# rst_n is released through kg_rst_sync and pps through kg_sync
set_false_path -from [get_ports {rst_n pps}]
