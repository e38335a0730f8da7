# Routed unit figures for make pnr

# Check the inputs
foreach name {UNIT_RESULTS UNIT_WC_LIBS UNIT_BC_LIBS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "unit_report: FAIL $name is not set"
    exit 2
  }
}
set results $::env(UNIT_RESULTS)

# Read both corners, the routed design and its extracted wires
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(UNIT_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Count signal nets with two or more pins and no wire
set signal_nets 0
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pin_count < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts "unit_report: signal_nets $signal_nets"
puts "unit_report: unrouted_nets $open_nets"

# Print setup at the slow corner and hold at both
# Count placed logic cells, leaving out fill and tap cells
set logic_cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getType] in {CORE CORE_TIEHIGH CORE_TIELOW CORE_ANTENNACELL BLOCK}} {
    incr logic_cells
  }
}
puts "unit_report: cells $logic_cells"

puts [format "unit_report: setup_wns_WC %.1f" [worst_slack -max -corner WC]]
puts [format "unit_report: setup_tns_WC %.1f" [total_negative_slack -max -corner WC]]
puts [format "unit_report: hold_wns_BC %.1f" [worst_slack -min -corner BC]]
puts [format "unit_report: hold_wns_WC %.1f" [worst_slack -min -corner WC]]
puts [format "unit_report: setup_wns_BC %.1f" [worst_slack -max -corner BC]]

# Keep the worst paths for the reader
report_checks -path_delay max -corner WC -group_path_count 5 -digits 1 > $results/unit_setup_WC.rpt
report_checks -path_delay min -corner BC -group_path_count 5 -digits 1 > $results/unit_hold_BC.rpt
puts "unit_report: done"
