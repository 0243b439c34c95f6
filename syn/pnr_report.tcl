# Sign-off figures of the routed block, one "pnr <name> <value>" line each

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts "pnr unrouted_nets $unrouted"

# Worst slack per corner
foreach corner $::env(CORNERS) {
  puts "pnr setup_$corner [format %.2f [sta::worst_slack -max -corner $corner]]"
  puts "pnr hold_$corner [format %.2f [sta::worst_slack -min -corner $corner]]"
}

# Worst paths of each clock crossing, for the log
foreach from_clock [all_clocks] {
  foreach to_clock [all_clocks] {
    if { $from_clock ne $to_clock } {
      report_checks -path_delay max -from $from_clock -to $to_clock -group_path_count 3 \
        -format end
    }
  }
}

# Cells without fillers and tap cells, macros among them
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] eq "CORE_WELLTAP" } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
}
puts "pnr cells $cells"
puts "pnr macros $macros"
puts "pnr area_um2 [format %.1f [expr {[rsz::design_area] * 1e12}]]"
