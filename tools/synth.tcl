# ARGUMENTS
set top ""
set file_list ""
set sdc_file ""
set out_dir ""
set libs {}
set dont_use {}
set blackboxes {}
set threads 8
set path_count 10
set resets {}
set units {}
set memory_limit 4096
set stages ""
set goal ""

set words $argv
while {[llength $words] > 0} {
  set words [lassign $words option value]
  switch -- $option {
    -top { set top $value }
    -f { set file_list $value }
    -sdc { set sdc_file $value }
    -out { set out_dir $value }
    -lib { lappend libs $value }
    -dont_use { lappend dont_use $value }
    -blackbox { lappend blackboxes $value }
    -threads { set threads $value }
    -paths { set path_count $value }
    -reset { lappend resets $value }
    -unit { lappend units $value }
    -memory_limit { set memory_limit $value }
    -stages { set stages $value }
    -goal { set goal $value }
    default { error "synth.tcl: unknown option $option" }
  }
}
foreach required {top file_list sdc_file out_dir} {
  if {[set $required] eq ""} {
    error "synth.tcl: -[string map {_file "" _list "" _dir ""} $required] is required"
  }
}
if {[llength $libs] == 0} {
  error "synth.tcl: no -lib given"
}

# FILE LIST
# Nested lists are read relative to their own folder, as -F does.
proc read_file_list {path sources_var defines_var includes_var} {
  upvar $sources_var sources $defines_var defines $includes_var includes
  set base [file dirname [file normalize $path]]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line "" line
    regsub {#.*$} $line "" line
    lappend words {*}[string trim $line]
  }
  while {[llength $words] > 0} {
    set words [lassign $words word]
    if {$word in {-F -f}} {
      set words [lassign $words nested]
      read_file_list [file join $base $nested] sources defines includes
    } elseif {[string match +define+* $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} {
          lappend defines $define
        }
      }
    } elseif {[string match +incdir+* $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} {
          lappend includes [file join $base $folder]
        }
      }
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "synth.tcl: $path: option $word is not handled"
    } else {
      lappend sources [file join $base $word]
    }
  }
}

set sources {}
set defines {}
set includes {}
read_file_list $file_list sources defines includes

# LIBRARIES
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# DESIGN
set read_options [list -top $top]
foreach define $defines {
  lappend read_options -define $define
}
foreach folder $includes {
  lappend read_options -include $folder
}
foreach box $blackboxes {
  lappend read_options -blackbox $box
}
set_memory_limit $memory_limit
set_design_rules -same_polarity
if {[llength $resets] > 0} {
  set_reset_inputs $resets
}
read_rtl {*}$read_options $sources
link_design $top
read_sdc $sdc_file

# BUILD
# The stages folder guides a later equivalence check of the netlist. Without a
# goal the build is balanced, and trades the time that the estimate of the
# layout leaves for area.
set build_options {}
if {$stages ne ""} {
  lappend build_options -stages $stages
}
if {$goal ne ""} {
  lappend build_options -goal $goal
}
synthesize {*}$build_options

# RESULTS
# Slacks are taken against the period of the constraints, and every endpoint
# that fails is listed so that the total can be checked against the sum.
file mkdir $out_dir
write_netlist [file join $out_dir $top.v]
report_results > [file join $out_dir results.rpt]
report_estimate > [file join $out_dir estimate.rpt]
report_cell_usage -flat > [file join $out_dir cells.rpt]
report_memories > [file join $out_dir memories.rpt]
report_checks -as_given -path_count 1000000 -slack_max 0 -format end > [file join $out_dir endpoints.rpt]
report_checks -as_given -path_count $path_count > [file join $out_dir paths.rpt]

set cells [get_cells *]
set macros 0
set area 0.0
foreach cell $cells {
  if {[get_property $cell is_macro]} {
    incr macros
  }
  set area [expr {$area + [get_property $cell area]}]
}
# The estimate of the layout takes buffering and sizing into account, which
# the path reports leave out, so the period that it gives the top is kept
# beside their slacks. A build for speed frees the period, and the estimate's
# slack then counts against the period found, not the clock.
set channel [open [file join $out_dir estimate.rpt] r]
set estimate_period ""
foreach line [split [read $channel] "\n"] {
  if {[regexp "^Module $top: period (\[0-9.\]+)," $line -> period]} {
    set estimate_period $period
  }
}
close $channel
if {$estimate_period eq ""} {
  error "synth.tcl: the estimate gives no period for $top"
}

set summary [open [file join $out_dir summary.rpt] w]
puts $summary "design $top"
foreach clock [all_clocks] {
  puts $summary "clock [get_full_name $clock] [get_property $clock period]"
}
puts $summary "wns [worst_slack -as_given]"
puts $summary "tns [total_negative_slack -as_given]"
puts $summary "cells [llength $cells]"
puts $summary "area [format %.3f $area]"
puts $summary "macros $macros"
puts $summary "estimate_period $estimate_period"
puts $summary "end"
close $summary

# Paths from input ports hide the worst internal path of a unit, so each unit
# also gets its worst path that starts at a register.
set register_clocks [all_registers -clock_pins]
foreach cell $cells {
  if {[get_property $cell is_macro]} {
    lappend register_clocks {*}[get_pins -of_objects $cell -filter "is_register_clock == true"]
  }
}
foreach unit $units {
  set unit_cells [get_cells -quiet $unit.*]
  if {[llength $unit_cells] == 0} {
    error "synth.tcl: no cell lies below $unit"
  }
  report_checks -as_given -to $unit_cells > [file join $out_dir unit_$unit.rpt]
  report_checks -as_given -from $register_clocks -to $unit_cells \
    > [file join $out_dir unit_internal_$unit.rpt]
}
