# Reports written at the end of the flow's synthesis script (SYNTH_GATESYN_TCL).
proc after_synthesis {} {
  set out $::env(SYNTH_REPORT_DIR)

  # ideal clocks, wires by fan-out, before repair
  report_worst_slack -max > $out/worst_slack.txt
  report_tns > $out/tns.txt
  report_design_area > $out/area.txt
  report_checks -path_count 5 > $out/paths.txt
  report_checks -path_count 20000 -format end > $out/endpoints.txt
  unit_paths $out

  # the layout estimate behind the closing note
  report_estimate -path_count 4 > $out/estimate.txt
}

# WORST PATH OF EACH UNIT
# The endpoint list comes worst first, so the first endpoint seen in a unit is its worst. A unit
# flattened into the top keeps its instance name as a prefix with a dot (u_hist.position_q).
proc unit_paths {out} {
  set worst [dict create]
  set in [open $out/endpoints.txt]
  while {[gets $in line] >= 0} {
    if {[regexp {^Endpoint (\S+), slack} $line -> end]} {
      set parts [split $end /]
      set unit [expr {[llength $parts] > 1 ? [lindex [split [lindex $parts 0] .] 0] : "ports"}]
      if {![dict exists $worst $unit]} {
        dict set worst $unit $end
      }
    }
  }
  close $in
  dict for {unit end} $worst {
    report_checks -to [list $end] > $out/path_$unit.txt
  }
}
