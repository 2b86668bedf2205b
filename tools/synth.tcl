# Synthesis of one top at the slow corner, with area, cell and timing reports.
#
#   gatesyn tools/synth.tcl [options] TOP FILE_LIST SDC OUT_DIR LIB..
#
# Options, ahead of the words above:
#   -threads N             threads of the run (1)
#   -dont_use "PATTERNS"   library cells that the layout flow bars too
#   -effort E              effort of synthesize (medium)
#   -define NAME[=VALUE]   a macro of the sources, again for more
#   -macro_libs "FILES"    Liberty files of RAM macros, read after LIB..
#   -unit NAME             synthesize this unit in place of TOP; the run goes to OUT_DIR/NAME
#   -unit_sdc FILE         constraints of the unit in place of SDC
#   -unit_files "FILES"    sources of the unit in place of FILE_LIST
#   -parameter NAME=VALUE  a parameter of the top, again for more
#   -run_name NAME         folder of a -unit run in place of NAME, for a run with parameters
#   -reset_cycles N        rising edges for which the job holds the resets (2)
#   -blackbox MODULE       keep a module as a box, compared at its pins; again for more
#   -pin_trees N           build buffer trees on nets to N or more register and macro data pins (0)
#
# Besides the netlist and reports, the run leaves what eqcheck needs: the stages of the run, the
# reference and its findings in OUT_DIR/eq, with a copy of the netlist, and the job eq.yaml in
# OUT_DIR. The job lists the source port of every clock of the constraints and every reset input.
#
# Liberty files follow the standard cells first, because the first library sets the time unit.

set threads 1
set dont_use {}
set effort medium
set unit {}
set unit_sdc {}
set unit_files {}
set extra_defines {}
set macro_libs {}
set parameters {}
set run_name {}
set reset_cycles 2
set blackboxes {}
set pin_trees 0

set words $argv
while {[llength $words] > 0 && [string match "-*" [lindex $words 0]]} {
  set words [lassign $words option value]
  switch -- $option {
    -threads {set threads $value}
    -dont_use {set dont_use $value}
    -effort {set effort $value}
    -unit {set unit $value}
    -unit_sdc {set unit_sdc $value}
    -unit_files {set unit_files $value}
    -define {lappend extra_defines $value}
    -macro_libs {set macro_libs $value}
    -parameter {lappend parameters $value}
    -run_name {set run_name $value}
    -reset_cycles {set reset_cycles $value}
    -blackbox {lappend blackboxes $value}
    -pin_trees {set pin_trees $value}
    default {error "synth.tcl: unknown option $option"}
  }
}
if {[llength $words] < 5} {
  error "synth.tcl: usage: \[options\] TOP FILE_LIST SDC OUT_DIR LIB.."
}
lassign $words top file_list sdc out_dir
set libs [concat [lrange $words 4 end] $macro_libs]

# FILES
# A file list holds one source a line, # comments and +define+NAME=VALUE lines.
proc read_file_list {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set files {}
  set defines {}
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "+define+*" $line]} {
      foreach define [split [string range $line 8 end] "+"] {
        if {$define ne ""} {
          lappend defines $define
        }
      }
      continue
    }
    lappend files $line
  }
  return [list $files $defines]
}

if {$unit ne ""} {
  if {$unit_sdc eq "" || [llength $unit_files] == 0} {
    error "synth.tcl: -unit needs -unit_sdc and -unit_files"
  }
  set top $unit
  set sdc $unit_sdc
  set files $unit_files
  set defines {}
  set out_dir [file join $out_dir [expr {$run_name eq "" ? $unit : $run_name}]]
} else {
  lassign [read_file_list $file_list] files defines
}
foreach path [concat $files [list $sdc] $libs] {
  if {![file exists $path]} {
    error "synth.tcl: missing input $path"
  }
}
file mkdir $out_dir
set eq_dir [file join $out_dir eq]
file delete -force $eq_dir
file mkdir $eq_dir

# LIBRARIES AND DESIGN
set_thread_count $threads
read_liberty {*}$libs
if {[llength $dont_use] > 0} {
  set_dont_use -quiet $dont_use
}

# Registers keep their polarity so that the netlist can go to the equivalence checker.
set_design_rules -same_polarity -no_loops

set read_args [list -top $top]
foreach define [concat $defines $extra_defines] {
  lappend read_args -define $define
}
foreach parameter $parameters {
  lappend read_args -parameter $parameter
}
foreach module $blackboxes {
  lappend read_args -blackbox $module
}
read_rtl {*}$read_args {*}$files
link_design $top
read_sdc $sdc

# SYNTHESIS
# By default the buffer trees of data nets of high fan-out are left to layout, and the report on
# ideal clocks then times such a net unbuffered. The whole design builds them from N pins on, so
# that report times the trees that layout will build.
if {$pin_trees > 0} {
  set_layout_estimate -figures [list pin_trees $pin_trees]
}
# The balanced goal builds for the clocks of the constraints; the speed goal would free the
# period, and a report against a clock that synthesis did not aim at would hide a miss.
synthesize -effort $effort -goal balanced -stages [file join $eq_dir stages]

write_verilog -noattr [file join $out_dir $top.v]
file copy [file join $out_dir $top.v] [file join $eq_dir $top.v]

# EQUIVALENCE JOB
# The reference holds the design as read, with the macros as boxes compared at their pins.
# eqcheck refuses inputs in its working folder, so it runs in OUT_DIR on the files of eq/.
write_reference -findings [file join $eq_dir ref.findings] [file join $eq_dir ref.v]

set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_name $source]
  }
}
set clock_ports [lsort -unique $clock_ports]

# Reset inputs are the ports that reach an asynchronous clear or preset. Without them the job
# compares from any power-up, and registers that synthesis joined or dropped because they agree
# from reset on leave the checker no relation to prove.
set reset_ports {}
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  foreach start [get_fanin -to $async_pins -startpoints_only] {
    if {[get_property $start is_port] && [get_property $start direction] eq "input"} {
      lappend reset_ports [get_name $start]
    }
  }
}
set reset_ports [lsort -unique $reset_ports]

# Every reset is active-low by the house rules, and a port named otherwise stops the run rather
# than enter the job at a level that may be wrong. The job holds the resets for two rising edges,
# because the reset synchronizer keeps a unit in reset through the two edges after its pin rises.
foreach port $reset_ports {
  if {![string match "*_n" $port]} {
    error "synth.tcl: reset input $port is not named as active-low"
  }
}

# Where the reference holds x or unchecked case choices, an x of the reference may take any
# value in the netlist.
set channel [open [file join $eq_dir ref.findings] r]
set findings [read $channel]
close $channel
set golden_x free
foreach line [split $findings "\n"] {
  if {[lindex $line 0] in {x undriven full_case parallel_case}} {
    set golden_x dont_care
  }
}

proc yaml_list {words} {
  set quoted {}
  foreach word $words {
    lappend quoted '$word'
  }
  return "\[[join $quoted {, }]\]"
}

set channel [open [file join $out_dir eq.yaml] w]
puts $channel "input_paths:"
puts $channel "  - \['eq/ref.v', 'eq/ref.v.boxes'\]"
puts $channel "  - \['eq/$top.v', 'eq/ref.v.boxes'\]"
puts $channel "verilog_design1_top: '$top'"
puts $channel "verilog_design2_top: '$top'"
puts $channel "liberty_files: [yaml_list [lmap path $libs {file normalize $path}]]"
puts $channel "mode: replace"
puts $channel "golden_x: $golden_x"
puts $channel "coarse_cells: true"
puts $channel "clock: [yaml_list $clock_ports]"
if {[llength $reset_ports] > 0} {
  puts $channel "reset: \{[join [lmap port $reset_ports {string cat $port {: 0}}] {, }]\}"
  puts $channel "reset_cycles: $reset_cycles"
}
# With two clocks the control rule is off: glitches and crossings between them go unchecked.
if {[llength $clock_ports] > 1} {
  puts $channel "control_rule: off"
}
puts $channel "hints: \['eq/stages'\]"
puts $channel "report_json: 'eq/report.json'"
close $channel

# REPORTS
report_results > [file join $out_dir results.rpt]
report_design_area > [file join $out_dir area.rpt]
report_cell_usage > [file join $out_dir cells.rpt]
report_estimate -path_count 4 > [file join $out_dir estimate.rpt]
report_checks -path_count 20 > [file join $out_dir timing.rpt]
# every endpoint within 100 ps of its clock, one line each, to find the paths near the period
report_checks -slack_max 100 -path_count 5000 -format end > [file join $out_dir near.rpt]

# worst setup slack of each clock, read from the first path of its own report
proc first_slack {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  if {[regexp {slack (-?[0-9.]+)} $text -> slack]} {
    return [format %.1f $slack]
  }
  return "none (no timed path)"
}

set clock_lines {}
foreach clock [all_clocks] {
  set name [get_name $clock]
  set path [file join $out_dir timing_$name.rpt]
  report_checks -to [get_clocks $name] -path_count 10 > $path
  lappend clock_lines "clock $name period [get_property $clock period] ps worst setup slack [first_slack $path]"
}

# paths into and out of the RAM macros, which close the loops that go through a read
set macros [get_cells -quiet -filter "is_macro == true" *]
if {[llength $macros] > 0} {
  set macro_inputs {}
  set macro_clocks {}
  foreach pin [get_pins -of_objects $macros] {
    if {[get_property $pin is_register_clock]} {
      lappend macro_clocks $pin
    } elseif {[get_property $pin direction] eq "input"} {
      lappend macro_inputs $pin
    }
  }
  report_checks -to $macro_inputs -path_count 10 > [file join $out_dir timing_to_macros.rpt]
  report_checks -from $macro_clocks -path_count 10 > [file join $out_dir timing_from_macros.rpt]
}

set channel [open [file join $out_dir results.rpt] r]
set results [read $channel]
close $channel
set channel [open [file join $out_dir slack.rpt] w]
puts $channel "top $top"
puts $channel "constraints $sdc"
puts -nonewline $channel $results
foreach line $clock_lines {
  puts $channel $line
}
close $channel
