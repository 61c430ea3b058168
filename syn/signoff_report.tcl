# After the final extraction: the worst setup and hold path at each corner, and whether every
# net is routed, one report each for syn/pnr_report.py
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -format full_clock_expanded > $::env(REPORTS_DIR)/6_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -format full_clock_expanded > $::env(REPORTS_DIR)/6_hold_$corner.rpt
}
set routed [open $::env(REPORTS_DIR)/6_routed.rpt w]
puts $routed "all nets routed: [design_is_routed]"
close $routed
