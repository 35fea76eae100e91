# Figures of the routed block for make pnr, written after the final report

set report_dir $::env(REPORTS_DIR)
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Cells and utilization, without fillers, decaps and taps
set cells 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP CORE_ENDCAP}} continue
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]

# Violations left by the detailed router, one entry each in its report
set drc_report $report_dir/5_route_drc.rpt
if {[file exists $drc_report]} {
  set handle [open $drc_report]
  set text [read $handle]
  close $handle
  set drc [regexp -all -line {^\s*violation type:} $text]
  if {$drc == 0 && [string trim $text] ne ""} {
    set drc unparsed
  }
} else {
  set drc missing
}

set out [open $report_dir/6_route_checks.rpt w]
puts $out "design [$block getName]"
puts $out "cells $cells"
puts $out [format "cell_area %.1f" $cell_area]
puts $out [format "core_area %.1f" $core_area]
puts $out [format "die_width %.2f" [expr {double([$die dx]) / $dbu}]]
puts $out [format "die_height %.2f" [expr {double([$die dy]) / $dbu}]]
puts $out [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]
puts $out "routed [design_is_routed -verbose]"
puts $out "drc $drc"

# Worst slack and worst path of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts $out [format "%s_%s %.1f" $check $corner [worst_slack -$delay -corner $corner]]
    report_checks -path_delay $delay -corner $corner -format full_clock_expanded \
      -fields {slew cap input net fanout} > $report_dir/6_route_${corner}_${check}.rpt
  }
}
close $out
