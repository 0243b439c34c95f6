# Timing constraints of one unit synthesized as its own top (ASAP7, times in ps)

set core_period 1667
set sample_period 13333

create_clock -name clk -period $core_period [get_ports clk_i]

# Sample domain
# Only the sample input and its flow top have the sample clock. Their sample
# ports are block pins, so they take the budget of the top-level constraints.
set sample_inputs {}
set sample_outputs {}
set sample_resets {}
if {[llength [get_ports -quiet sample_clk_i]]} {
  create_clock -name sample_clk -period $sample_period [get_ports sample_clk_i]

  set sample_inputs [get_ports {sample_valid_i sample_i_i* sample_q_i* epoch_i}]
  set sample_outputs [get_ports {epoch_o}]
  set sample_resets [get_ports sample_rst_ni]
  set_input_delay -clock sample_clk -max [expr {0.40 * $sample_period}] $sample_inputs
  set_input_delay -clock sample_clk -min [expr {0.02 * $sample_period}] $sample_inputs
  set_output_delay -clock sample_clk -max [expr {0.40 * $sample_period}] $sample_outputs
  set_output_delay -clock sample_clk -min [expr {0.01 * $sample_period}] $sample_outputs

  # Clock crossings
  # The two clocks have no phase relation. Every crossing ends in the first
  # stage of a bz_cdc_sync (the Gray pointers and the clear handshake of the
  # sample FIFO, the bz_pulse_sync levels, the control levels from the core
  # ports), in a core flop behind the read multiplexer of the FIFO storage,
  # or in the epoch timer's held period. We time them as
  # data paths of at most one core period with the clock latency left out,
  # which is what -datapath_only means elsewhere, and drop their hold checks,
  # which mean nothing between unrelated edges. One core period keeps the
  # skew among the Gray pointer bits below the fastest pointer step, and
  # keeps a close or request level ahead of the pointer jump behind it, which
  # crosses with one more synchronizer stage. Storage data is written at
  # least three core cycles before its pointer is seen, so the same limit
  # holds it. The held period takes the host's EPOCH_PERIOD without a
  # synchronizer, but it loads only while the timer is stopped, and it is
  # read only while the timer runs. Its last load before a start comes a
  # sample period or more after the last write. A core reset that changes
  # the host's value also closes the FIFO, whose close stops the timer until
  # the read side has reopened. The same limit holds this path. It
  # also keeps a sync send request cut by a core reset within a sample period
  # of the FIFO's close, which the write side relies on to drop that send.
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks sample_clk] $core_period
  set_max_delay -ignore_clock_latency -from [get_clocks sample_clk] -to [get_clocks clk] $core_period
  set_false_path -hold -from [get_clocks clk] -to [get_clocks sample_clk]
  set_false_path -hold -from [get_clocks sample_clk] -to [get_clocks clk]

  # The raw sample reset is taken like the core reset below.
  set_input_delay -clock sample_clk -max [expr {0.40 * $sample_period}] $sample_resets
  set_input_delay -clock sample_clk -min [expr {0.02 * $sample_period}] $sample_resets
  set_false_path -from $sample_resets
}

# Unit ports
# Every port is taken as a flop of a neighbouring unit, with the same budget
# as the core ports of the top level. That flop hangs on the same clock tree,
# so its data leaves one insertion delay after the ideal edge. The minimum
# input delay covers that delay and the flop's clock to Q. At 5% of the
# period the hold repair of the DMA layout ran out of buffers at -107 ps.
set unit_inputs [delete_from_list [all_inputs] \
  [concat [get_ports {clk_i rst_ni}] [get_ports -quiet sample_clk_i] $sample_resets $sample_inputs]]
set unit_outputs [delete_from_list [all_outputs] $sample_outputs]
set_input_delay -clock clk -max [expr {0.40 * $core_period}] $unit_inputs
set_input_delay -clock clk -min [expr {0.25 * $core_period}] $unit_inputs
set_output_delay -clock clk -max [expr {0.40 * $core_period}] $unit_outputs
set_output_delay -clock clk -min [expr {0.02 * $core_period}] $unit_outputs

# Reset pin
# In the top level the reset comes from bz_rst_sync, whose release is timed
# there, so the pin-to-flop paths are not timed here. A flow top that holds
# its own bz_rst_sync feeds the pin only to the synchronizer's asynchronous
# clear, and the release from its last stage is timed as recovery and
# removal in its own domain.
set_input_delay -clock clk -max [expr {0.40 * $core_period}] [get_ports rst_ni]
set_input_delay -clock clk -min [expr {0.05 * $core_period}] [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
