# Per-corner slack and routing summary, written beside the flow's final report

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Worst slack at each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "slack %s setup %.2f" $corner $setup]
  puts $report [format "slack %s hold %.2f" $corner $hold]
}

# Period, source pin and propagation of every clock
foreach clock [all_clocks] {
  set sources {}
  foreach source [get_property $clock sources] {
    lappend sources [get_full_name $source]
  }
  if {[llength $sources] == 0} {
    set sources none
  }
  puts $report [format "clock %s period %.2f source %s propagated %d" [get_name $clock] \
    [get_property $clock period] [join $sources ,] [get_property $clock is_propagated]]
}

# Constraint gaps: a port without a minimum or a maximum delay, an untimed endpoint, an unclocked
# register or a cut loop. Only a silent check with a true result counts as met, and the lists of
# pins go to the log.
foreach gap {no_input_delay no_output_delay unconstrained_endpoints no_clock loops} {
  with_output_to_variable listing {
    set passed [check_setup -verbose -$gap]
  }
  puts -nonewline $listing
  puts $report "constraints $gap [expr {$passed == 1 && $listing eq {} ? {met} : {failed}}]"
}

# Reset paths, which the constraints time only once the reset has its buffer tree
foreach port [get_ports -quiet {rst_ni rst_no}] {
  set end [expr {[get_property $port direction] eq "input" ? "-from" : "-to"}]
  puts $report [format "reset %s setup %d hold %d" [get_name $port] \
    [llength [find_timing_paths $end $port -path_delay max]] \
    [llength [find_timing_paths $end $port -path_delay min]]]
}

# Operating point of each standard cell's library at each corner, from the delay calculation of
# one arc of one instance. The macros have a single Liberty view, which both corners read.
set block [ord::get_db_block]
set samples {}
foreach inst [get_cells *] {
  set cell [get_property $inst ref_name]
  if {[dict exists $samples $cell]} {
    continue
  }
  if {[[[$block findInst [get_full_name $inst]] getMaster] isBlock]} {
    continue
  }
  set edges [get_timing_edges -of_objects $inst]
  if {[llength $edges] > 0} {
    dict set samples $cell [lindex $edges 0]
  }
}
foreach corner $::env(CORNERS) {
  set points {}
  dict for {cell edge} $samples {
    with_output_to_variable calculation {
      report_dcalc -from [get_property $edge from_pin] -to [get_property $edge to_pin] \
        -corner $corner
    }
    if {![regexp {\mV = (-?[0-9.]+) T = (-?[0-9.]+)} $calculation -> voltage temperature]} {
      error "no operating point of $cell at corner $corner"
    }
    dict incr points [format "voltage %.2f temperature %.2f" $voltage $temperature]
  }
  dict for {point cells} $points {
    puts $report "corner $corner $point cells $cells"
  }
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
