# Reports written at the end of the flow's synthesis script (SYNTH_GATESYN_TCL).
proc after_synthesis {} {
  set out $::env(SYNTH_REPORT_DIR)

  # ideal clocks, wires by fan-out, before repair
  report_worst_slack -max > $out/worst_slack.txt
  report_tns > $out/tns.txt
  report_design_area > $out/area.txt
  report_checks -path_count 5 > $out/paths.txt
  report_checks -path_count 20000 -format end > $out/endpoints.txt

  # the layout estimate behind the closing note
  report_estimate -path_count 4 > $out/estimate.txt
}
