# Sign-off reports of the routed block, written after the flow's final report (POST_FINAL_REPORT_TCL).
set out $::env(REPORTS_DIR)

# SLACK AT EACH CORNER
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    -format full_clock_expanded -fields {slew cap fanout} > $out/signoff_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    -format full_clock_expanded -fields {slew cap fanout} > $out/signoff_hold_$corner.rpt
}

# SLACK AT THE PORTS
# Worst path from an input other than the clock, then worst path to an output
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set file $out/signoff_ports_${check}_$corner.rpt
    report_checks -path_delay $delay -corner $corner -from [all_inputs -no_clocks] \
      -format full_clock_expanded -fields {slew cap fanout} > $file
    report_checks -path_delay $delay -corner $corner -to [all_outputs] \
      -format full_clock_expanded -fields {slew cap fanout} >> $file
  }
}

# LAYOUT FIGURES
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

proc box_area {box dbu} {
  expr {double([$box dx]) * [$box dy] / $dbu / $dbu}
}

set counts [dict create macro 0 standard 0 physical 0]
set areas [dict create macro 0.0 standard 0.0 physical 0.0]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  switch -glob -- [$master getType] {
    BLOCK* { set kind macro }
    CORE_SPACER - CORE_WELLTAP - ENDCAP* { set kind physical }
    default { set kind standard }
  }
  dict incr counts $kind
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  dict set areas $kind [expr {[dict get $areas $kind] + $area}]
}

# Signal nets with two or more pins and no wire at all
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set core_area [box_area [$block getCoreArea] $dbu]
set used [expr {[dict get $areas macro] + [dict get $areas standard]}]
set file [open $out/signoff_layout.rpt w]
puts $file [format "die_area_um2 %.1f" [box_area [$block getDieArea] $dbu]]
puts $file [format "core_area_um2 %.1f" $core_area]
puts $file "macro_count [dict get $counts macro]"
puts $file "standard_cell_count [dict get $counts standard]"
puts $file "physical_cell_count [dict get $counts physical]"
puts $file [format "macro_area_um2 %.1f" [dict get $areas macro]]
puts $file [format "standard_cell_area_um2 %.1f" [dict get $areas standard]]
puts $file [format "utilization_percent %.1f" [expr {100.0 * $used / $core_area}]]
puts $file "unrouted_nets $unrouted"
puts $file "routed [expr {[design_is_routed] ? 1 : 0}]"
close $file
