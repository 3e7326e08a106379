# SIGN-OFF FIGURES
# Slacks are given per corner in picoseconds, and the failing endpoints of each
# corner and side go to their own file, so the reader can count them.
set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]
puts $signoff "design $::env(DESIGN_NAME)"

# CLOCKS
foreach clock [all_clocks] {
  puts $signoff [format "clock %s %.3f" [get_name $clock] [expr {[$clock period] * 1e12}]]
}

foreach corner $::env(CORNERS) {
  set scene [sta::find_corner $corner]
  foreach {delay side} {max setup min hold} {
    set worst [expr {[sta::worst_slack_scene $scene $delay] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $delay] * 1e12}]
    puts $signoff [format "slack %s %s worst %.4f total %.4f" $corner $side $worst $total]
    set endpoint_file [file join $::env(REPORTS_DIR) 6_signoff_${corner}_${side}.rpt]
    report_checks -path_delay $delay -scenes $corner -format end -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 -digits 4 > $endpoint_file
  }
}

# RESET CHECKS
# The hook before the clock tree puts the reset's recovery and removal checks
# back, so every asynchronous pin that a signal drives must be timed by both.
proc is_constant {net} {
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    set cell [get_cells -of_objects $pin]
    if {[llength [get_pins -quiet -of_objects $cell -filter "direction == input"]] == 0} {
      return 1
    }
  }
  return 0
}

set async_pins {}
set tied 0
foreach pin [all_registers -async_pins] {
  set net [get_nets -quiet -of_objects $pin]
  if {$net ne "" && [is_constant $net]} {
    incr tied
  } else {
    lappend async_pins $pin
  }
}
set timed [dict create recovery 0 removal 0]
if {[llength $async_pins] > 0} {
  set count [expr {[llength $async_pins] + 10}]
  foreach delay {max min} {
    foreach end [find_timing_paths -path_delay $delay -to $async_pins \
      -group_path_count $count -endpoint_path_count 1] {
      set role [$end check_role]
      if {[dict exists $timed $role]} {
        dict incr timed $role
      }
    }
  }
}
puts $signoff [format "async_pins %d tied %d recovery %d removal %d" [llength $async_pins] \
  $tied [dict get $timed recovery] [dict get $timed removal]]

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
