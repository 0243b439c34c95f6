# Timing of the synthesized netlist at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are still unbuffered nets before placement, so only data pins are
# timed here. The flow checks recovery and removal after the tree is built.
set sta_recovery_removal_checks_enabled 0

check_setup -verbose
report_cell_usage
report_clock_min_period
report_tns
report_wns
report_worst_slack -max
report_worst_slack -min
report_checks -path_delay max -group_path_count 20 -format end
report_checks -path_delay max -fields {slew cap fanout}
