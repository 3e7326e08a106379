# SETTINGS
foreach name {RESET_TOP RESET_NETLIST RESET_SDC RESET_LEFS RESET_LIBS RESET_SYNCHRONIZER RESET_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "reset_checks: $name is not set"
  }
}
set top $::env(RESET_TOP)
set synchronizer $::env(RESET_SYNCHRONIZER)
set units {}
if {[info exists ::env(RESET_UNITS)]} {
  set units $::env(RESET_UNITS)
}

# DESIGN
foreach lef $::env(RESET_LEFS) {
  read_lef $lef
}
foreach lib $::env(RESET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RESET_NETLIST)
link_design $top
read_sdc $::env(RESET_SDC)
if {[info exists ::env(RESET_DONT_USE)] && $::env(RESET_DONT_USE) ne ""} {
  set_dont_use $::env(RESET_DONT_USE)
}

proc ps {seconds} {
  return [format %.4f [expr {$seconds * 1e12}]]
}

proc output_nets {cell} {
  set nets {}
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    lappend nets {*}[get_nets -quiet -of_objects $pin]
  }
  return $nets
}

# A net whose driver has no inputs (a tie cell) holds a constant.
proc is_constant {net} {
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    set cell [get_cells -of_objects $pin]
    if {[llength [get_pins -quiet -of_objects $cell -filter "direction == input"]] == 0} {
      return 1
    }
  }
  return 0
}

proc async_pins {} {
  set pins {}
  foreach pin [all_registers -async_pins] {
    dict set pins [get_full_name $pin] $pin
  }
  return $pins
}

set register_cells {}
foreach cell [all_registers -cells] {
  dict set register_cells [get_full_name $cell] 1
}
set async_pins [async_pins]

# FLOPS BEHIND THE RESET PORT
# The whole cone of rst_n is walked up to the flops. An asynchronous pin is
# marked tree if only buffers and inverters lie on its way, and logic else.
set found {}
set pending [list [list [get_nets rst_n] tree]]
set visited {}
while {[llength $pending] > 0} {
  set pending [lassign $pending item]
  lassign $item net way
  set key "[get_full_name $net] $way"
  if {[dict exists $visited $key]} {
    continue
  }
  dict set visited $key 1
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
    set name [get_full_name $pin]
    set cell [get_cells -of_objects $pin]
    if {[dict exists $async_pins $name]} {
      if {![dict exists $found $name] || $way eq "logic"} {
        dict set found $name $way
      }
      continue
    }
    if {[dict exists $register_cells [get_full_name $cell]]} {
      continue
    }
    set lib_cell [get_lib_cells -of_objects $cell]
    if {$lib_cell eq "" || [get_property $lib_cell is_memory]} {
      continue
    }
    set next $way
    if {![get_property $lib_cell is_buffer] && ![get_property $lib_cell is_inverter]} {
      set next logic
    }
    foreach out [output_nets $cell] {
      lappend pending [list $out $next]
    }
  }
}

set report [open [file join $::env(RESET_OUT) reset_port.rpt] w]
puts $report "# Flops of the reset synchronizer, and every asynchronous pin behind rst_n"
set synchronizer_count 0
foreach name [lsort [dict keys $register_cells]] {
  if {[string match $synchronizer.* $name]} {
    puts $report "synchronizer $name"
    incr synchronizer_count
  }
}
foreach name [lsort [dict keys $found]] {
  puts $report "[dict get $found $name] $name"
}
puts $report "end $synchronizer_count [dict size $found]"
close $report
if {$synchronizer_count == 0} {
  error "reset_checks: no flop lies below $synchronizer"
}

# RECOVERY AND REMOVAL AT THE TOP'S OWN FLOPS
# Synthesis leaves the reset nets unbuffered, and one inverter drives the
# whole synchronized reset. The nets are buffered for slew and load first, as
# the layout's first repair would, but without placement or wires. Flops below
# a unit are timed in the unit's layout, and those of the synchronizer are
# excluded by the constraints.
repair_design -pre_placement
set async_pins [async_pins]

proc below_any {name prefixes} {
  foreach prefix $prefixes {
    if {[string match $prefix.* $name]} {
      return 1
    }
  }
  return 0
}

set timed {}
set constant_count 0
set check_count 0
set report [open [file join $::env(RESET_OUT) reset_top.rpt] w]
puts $report "# Asynchronous pins of the flops of $top outside its units, slacks in ps"
foreach name [lsort [dict keys $async_pins]] {
  set cell_name [string range $name 0 [expr {[string last / $name] - 1}]]
  if {[below_any $cell_name [concat $units [list $synchronizer]]]} {
    continue
  }
  set pin [dict get $async_pins $name]
  set net [get_nets -quiet -of_objects $pin]
  if {$net ne "" && [is_constant $net]} {
    puts $report "constant $name"
    incr constant_count
  } else {
    puts $report "pin $name"
    dict set timed $name $pin
  }
}

if {[dict size $timed] > 0} {
  set pins [dict values $timed]
  set count [expr {[llength $pins] + 10}]
  foreach delay {max min} {
    set ends [find_timing_paths -path_delay $delay -to $pins -group_path_count $count \
      -endpoint_path_count 1]
    foreach end $ends {
      set start [[$end path] start_path]
      puts $report [format "%s %s %s from %s" [$end check_role] \
        [get_full_name [$end pin]] [ps [$end slack]] [get_full_name [$start pin]]]
      incr check_count
    }
  }
}
puts $report "end [dict size $timed] $constant_count $check_count"
close $report
