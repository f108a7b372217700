# One 96 MHz clock. Inputs and outputs get separate minimum and maximum
# delays.
set clk_period 10.416
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.2 [get_clocks clk]

set data_in [delete_from_list [all_inputs] [get_ports -quiet {clk rst_n rst_async_n pps}]]
set_input_delay -max [expr {0.4 * $clk_period}] -clock clk $data_in
set_input_delay -min 0.3 -clock clk $data_in
set_output_delay -max [expr {0.4 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 0.3 -clock clk [all_outputs]

# pps is asynchronous, so it goes through the synchronizer wrapper (kg_sync)
# and is not timed
set pps_port [get_ports -quiet pps]
if {[llength $pps_port]} {
  set_false_path -from $pps_port
}

# Reset
# kg_top's rst_n is asynchronous and clears only the two stages of kg_rst_sync,
# so that path alone is false. kg_rst_sync's own run has the same pin as
# rst_async_n. Every other unit takes its rst_n from the synchronizer's second
# stage, so it gets a flop's clock to output like the other registered ports,
# and the reset release is timed as recovery and removal once placement has
# buffered the net.
if {[current_design] eq "kg_top"} {
  set sync_stages [get_cells -quiet {u_rst_sync.stages* u_rst_sync/stages*}]
  if {[llength $sync_stages] == 0} {
    error "constraint.sdc: kg_top has no reset synchronizer stages (u_rst_sync)"
  }
  set_false_path -from [get_ports rst_n] -to $sync_stages
} elseif {[llength [get_ports -quiet rst_async_n]]} {
  set_false_path -from [get_ports rst_async_n]
} elseif {[llength [get_ports -quiet rst_n]]} {
  set_input_delay -max 0.30 -clock clk [get_ports rst_n]
  set_input_delay -min 0.30 -clock clk [get_ports rst_n]
}
