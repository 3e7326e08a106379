# SIGN-OFF FIGURES
# Slacks are given per corner in picoseconds, and the failing endpoints of each
# corner and side go to their own file, so the reader can count them.
set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]
puts $signoff "design $::env(DESIGN_NAME)"

foreach corner $::env(CORNERS) {
  set scene [sta::find_corner $corner]
  foreach {delay side} {max setup min hold} {
    set worst [expr {[sta::worst_slack_scene $scene $delay] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $delay] * 1e12}]
    puts $signoff [format "slack %s %s worst %.2f total %.2f" $corner $side $worst $total]
    set endpoint_file [file join $::env(REPORTS_DIR) 6_signoff_${corner}_${side}.rpt]
    report_checks -path_delay $delay -scenes $corner -format end -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 > $endpoint_file
  }
}

# AREA AND POWER
set block [ord::get_db_block]
set instances 0
set macros 0
foreach inst [$block getInsts] {
  incr instances
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
puts $signoff "instances $instances"
puts $signoff "macros $macros"

report_design_area > [file join $::env(REPORTS_DIR) 6_signoff_area.rpt]
foreach corner $::env(CORNERS) {
  report_power -corner $corner > [file join $::env(REPORTS_DIR) 6_signoff_power_${corner}.rpt]
}

# WIRING
puts $signoff "wiring_faults [check_wiring]"
close $signoff
