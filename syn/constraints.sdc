# Timing constraints for tbx_top (ASAP7 units: picoseconds)

set clock_period 2222
set input_max 600
set input_min 50
set output_max 600
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Constrain every data port with separate minimum and maximum delays
# pps is one of them on purpose. It is sampled by a single flop, so that chips fed the same pulse
# see it in the same cycle, and it needs the same setup and hold as the data inputs.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Time the synchronized reset like a data input
# The chip reset only feeds the release synchronizer, whose flops take it asynchronously, so it
# is a false path in tbx_top and tbx_reset_sync. In every other unit rst_n is the synchronizer's
# output, launched by clk, and it gets the data port budgets so that the recovery and removal of
# the clears are timed and repaired in each unit.
if {[llength [get_cells -quiet u_reset_sync]] || [llength [get_ports -quiet rst_sync_n]]} {
  set_false_path -from [get_ports rst_n]
} else {
  set_input_delay -clock clk -max $input_max [get_ports rst_n]
  set_input_delay -clock clk -min $input_min [get_ports rst_n]
}
