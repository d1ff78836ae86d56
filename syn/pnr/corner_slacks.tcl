# Worst setup and hold slack at each corner, after the clock tree and after global
# routing, one "name value" a line
set step [expr {[grt::have_routes] ? "grt" : "cts"}]
set out [open $::env(REPORTS_DIR)/${step}_corners.rpt w]
foreach corner $::env(CORNERS) {
  puts $out [format "setup_slack_ps_$corner %.1f" [worst_slack -max -corner $corner]]
  puts $out [format "hold_slack_ps_$corner %.1f" [worst_slack -min -corner $corner]]
}
close $out
