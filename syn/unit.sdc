# Timing constraints of one unit synthesized as its own top (ASAP7, times in ps)

set core_period 1667

create_clock -name clk -period $core_period [get_ports clk_i]

# Unit ports
# Every port is taken as a flop of a neighbouring unit, with the same budget
# as the core ports of the top level. That flop hangs on the same clock tree,
# so its data leaves one insertion delay after the ideal edge. The minimum
# input delay covers that delay and the flop's clock to Q. At 5% of the
# period the hold repair of the DMA layout ran out of buffers at -107 ps.
set unit_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set unit_outputs [all_outputs]
set_input_delay -clock clk -max [expr {0.40 * $core_period}] $unit_inputs
set_input_delay -clock clk -min [expr {0.25 * $core_period}] $unit_inputs
set_output_delay -clock clk -max [expr {0.40 * $core_period}] $unit_outputs
set_output_delay -clock clk -min [expr {0.02 * $core_period}] $unit_outputs

# Reset pin
# In the top level the reset comes from bz_rst_sync, whose release is timed
# there, so the pin-to-flop paths are not timed here.
set_input_delay -clock clk -max [expr {0.40 * $core_period}] [get_ports rst_ni]
set_input_delay -clock clk -min [expr {0.05 * $core_period}] [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
