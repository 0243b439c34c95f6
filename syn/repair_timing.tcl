# Timing of the synthesized netlist after the floorplan's netlist repair
# (slow corner)

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set sta_recovery_removal_checks_enabled 0

# Same repair as the floorplan step of the flow. Abc leaves long buffer
# chains on wide fanouts, which this step takes out again, so the synthesis
# figure alone overstates those paths.
repair_timing -setup -skip_last_gasp -sequence "unbuffer,sizeup,swap,vt_swap"

report_cell_usage
report_clock_min_period
report_tns
report_wns
report_worst_slack -max
report_worst_slack -min
report_checks -path_delay max -group_path_count 20 -format end
report_checks -path_delay max -fields {slew cap fanout}
