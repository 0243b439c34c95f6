# Batz-GNSS timing constraints (ASAP7, times in ps)

set core_period 1667
set sample_period 13333

create_clock -name clk -period $core_period [get_ports clk_i]
create_clock -name sample_clk -period $sample_period [get_ports sample_clk_i]

# The two clocks have no phase relation, and every crossing goes through the
# Gray-coded pointers of the sample FIFO or a bz_sync or bz_pulse_sync
# synchronizer, so no path between them is timed.
set_clock_groups -asynchronous -group {clk} -group {sample_clk}

# Core domain ports
set core_inputs [get_ports {apb_req_i* axi_rsp_i*}]
set core_outputs [get_ports {apb_rsp_o* axi_req_o* irq_o irq_meas_o}]
set_input_delay -clock clk -max [expr {0.40 * $core_period}] $core_inputs
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $core_inputs
set_output_delay -clock clk -max [expr {0.40 * $core_period}] $core_outputs
set_output_delay -clock clk -min [expr {0.02 * $core_period}] $core_outputs

# Sample domain ports
set sample_inputs [get_ports {sample_valid_i sample_i_i* sample_q_i* epoch_i}]
set sample_outputs [get_ports {epoch_o}]
set_input_delay -clock sample_clk -max [expr {0.40 * $sample_period}] $sample_inputs
set_input_delay -clock sample_clk -min [expr {0.02 * $sample_period}] $sample_inputs
set_output_delay -clock sample_clk -max [expr {0.40 * $sample_period}] $sample_outputs
set_output_delay -clock sample_clk -min [expr {0.01 * $sample_period}] $sample_outputs

# Reset pins
# The raw resets reach only the asynchronous clear of bz_rst_sync, which
# releases them in step with its own clock, so the pin-to-flop paths are not
# timed. The delays still describe the pins for the tools that ask for them.
set_input_delay -clock clk -max [expr {0.40 * $core_period}] [get_ports rst_ni]
set_input_delay -clock clk -min [expr {0.05 * $core_period}] [get_ports rst_ni]
set_input_delay -clock sample_clk -max [expr {0.40 * $sample_period}] [get_ports sample_rst_ni]
set_input_delay -clock sample_clk -min [expr {0.02 * $sample_period}] [get_ports sample_rst_ni]
set_false_path -from [get_ports {rst_ni sample_rst_ni}]
