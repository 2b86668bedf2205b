# Timing of each corner and the size of the layout, written after the final report on the
# extracted parasitics, for syn/pnr_report.py.
set summary [open $::env(REPORTS_DIR)/6_corners.rpt w]

# TIMING BY CORNER
foreach corner $::env(WT_CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack] 0]
    if {$worst eq ""} {
      error "pnr_corners.tcl: no $check path at corner $corner"
    }
    set total 0.0
    set failing [find_timing_paths -path_delay $delay -scenes $corner -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1]
    foreach path_end $failing {
      set total [expr {$total + [get_property $path_end slack]}]
    }
    puts $summary [format "timing %s %s worst %.1f total %.1f failing %d" $corner $check \
      [get_property $worst slack] $total [llength $failing]]
  }
}

# CLOCK CROSSINGS
# The paths between the line and the host clock, which the constraints bound by a maximum delay,
# by direction. A unit on one clock has none. Each corner is timed in a mode of its own, whose
# clocks are its own objects.
set modes [lmap mode [get_modes] {get_name $mode}]
if {[llength [get_clocks -quiet clk_line]] > 0 && [llength [get_clocks -quiet clk_host]] > 0} {
  foreach corner $::env(WT_CORNERS) {
    if {[lsearch -exact $modes $corner] >= 0} {
      set_mode $corner
    }
    set line_clocks [get_clocks {clk_line clk_line_ports}]
    set host_clocks [get_clocks {clk_host clk_host_ports}]
    foreach {from to from_name to_name} [list $line_clocks $host_clocks line host \
      $host_clocks $line_clocks host line] {
      set paths [find_timing_paths -path_delay max -scenes $corner -from $from -to $to \
        -sort_by_slack -group_path_count 1000000 -endpoint_path_count 1]
      if {[llength $paths] > 0} {
        puts $summary [format "crossing %s %s %s worst %.1f paths %d" $corner $from_name $to_name \
          [get_property [lindex $paths 0] slack] [llength $paths]]
      } else {
        puts $summary "crossing $corner $from_name $to_name paths 0"
      }
    }
  }
  if {[lsearch -exact $modes [lindex $::env(WT_CORNERS) 0]] >= 0} {
    set_mode [lindex $::env(WT_CORNERS) 0]
  }
} else {
  puts $summary "crossing none"
}

# SIZE
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $microns / $microns}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $microns / $microns}]

set cells 0
set macros 0
set physical 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[lsearch -exact {CORE_SPACER CORE_WELLTAP} [$master getType]] >= 0} {
    incr physical
    continue
  } else {
    incr cells
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $microns \
    / $microns}]
}
puts $summary [format "area die %.1f core %.1f cells %.1f utilization %.1f" $die_area $core_area \
  $cell_area [expr {100.0 * $cell_area / $core_area}]]
puts $summary "count cells $cells macros $macros physical $physical"

# POWER GRID
# Every supply pin, the macros' among them, must be joined to the grid of its net.
foreach net {VDD VSS} {
  set state [expr {[catch {check_power_grid -net $net}] ? "cut off" : "connected"}]
  puts $summary "power $net $state"
}
close $summary

# worst path of each corner, for the unit's timing notes
foreach corner $::env(WT_CORNERS) {
  report_checks -path_delay max -scenes $corner -sort_by_slack -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_worst_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -sort_by_slack -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_worst_hold_$corner.rpt
}
