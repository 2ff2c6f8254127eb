# Per-corner slack and routing summary, written beside the flow's final report

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Worst slack at each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "slack %s setup %.2f" $corner $setup]
  puts $report [format "slack %s hold %.2f" $corner $hold]
}

# Clock insertion delay at each corner, from the unit's clk_i pin to its registers and macros
foreach corner $::env(CORNERS) {
  with_output_to_variable latency_report {
    report_clock_latency -clock clk_i -corner $corner
  }
  if {![regexp {rise -> rise.*?\n\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency\n} $latency_report -> \
    early late]} {
    error "no clock latency of clk_i at corner $corner"
  }
  puts $report [format "tree %s early %.2f late %.2f" $corner $early $late]
}

# Signal nets with two or more pins and no routed wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted_nets
  }
}
puts $report "nets signal $signal_nets"
puts $report "nets unrouted $unrouted_nets"

# Size
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / pow([$block getDbUnitsPerMicron], 2)}]
set cell_area 0.0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP_PRE} } {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
set cell_area [expr {$cell_area / pow([$block getDbUnitsPerMicron], 2)}]
puts $report "cells $cells"
puts $report [format "area cells %.1f" $cell_area]
puts $report [format "area core %.1f" $core_area]
close $report
