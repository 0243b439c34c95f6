# Batz-GNSS timing constraints (ASAP7, times in ps)

set core_period 1667
set sample_period 13333

create_clock -name clk -period $core_period [get_ports clk_i]
create_clock -name sample_clk -period $sample_period [get_ports sample_clk_i]

# Clock crossings
# The two clocks have no phase relation. Every crossing ends in the first
# stage of a bz_cdc_sync (the Gray pointers and the clear handshake of the sample
# FIFO, bz_pulse_sync requests and acknowledges, the control levels), in a
# core flop behind the read multiplexer of the FIFO storage, or in the epoch
# timer's held period. We time these paths as data paths of at most one core
# period, clock latency left out, and drop their hold checks, which mean
# nothing between unrelated edges.
# One core period keeps the skew among the Gray pointer bits below the
# fastest pointer step, and keeps a close or request level ahead of the
# pointer jump behind it, which crosses with one more synchronizer stage.
# Storage data is written at least three core cycles before its pointer is
# seen, so the same limit holds it as well. The held period takes the host's
# EPOCH_PERIOD without a synchronizer, but it loads only while the timer is
# stopped, and it is read only while the timer runs. Its last load before a
# start comes a sample period or more after the last write. A core reset
# that changes the host's value also closes the FIFO, whose close stops the
# timer until the read side has reopened. The same limit holds this path.
# It also keeps a sync send request cut by a core reset within a sample
# period of the FIFO's close, which the write side relies on to drop that
# send.
set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks sample_clk] $core_period
set_max_delay -ignore_clock_latency -from [get_clocks sample_clk] -to [get_clocks clk] $core_period
set_false_path -hold -from [get_clocks clk] -to [get_clocks sample_clk]
set_false_path -hold -from [get_clocks sample_clk] -to [get_clocks clk]

# Core domain ports
set core_inputs [get_ports {apb_req_i* axi_rsp_i*}]
set core_outputs [get_ports {apb_rsp_o* axi_req_o* irq_o irq_meas_o}]
set_input_delay -clock clk -max [expr {0.40 * $core_period}] $core_inputs
# The minimum holds the clock insertion delay of the driving flop, which is
# clocked from the same tree, as in the unit constraints.
set_input_delay -clock clk -min [expr {0.25 * $core_period}] $core_inputs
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
