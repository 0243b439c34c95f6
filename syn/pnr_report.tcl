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

set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if { ![[$inst getMaster] isFiller] && [[$inst getMaster] getType] ne "CORE_WELLTAP" } {
    incr cells
  }
}
puts "pnr cells $cells"
puts "pnr macros [llength [get_cells -hierarchical -filter "is_memory == true"]]"
puts "pnr area_um2 [format %.1f [rsz::design_area]]"
