if {[llength $argv] != 2} {
  error "port_paths.tcl: usage: gatesyn tools/port_paths.tcl TOP FILE_LIST"
}
lassign $argv top file_list

# FILES
# A file list holds one source a line, # comments and +define+NAME=VALUE lines.
set channel [open $file_list r]
set files {}
set defines {}
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "+define+*" $line]} {
    foreach define [split [string range $line 8 end] "+"] {
      if {$define ne ""} {
        lappend defines -define $define
      }
    }
    continue
  }
  lappend files $line
}
close $channel

read_rtl -top $top {*}$defines {*}$files
link_design $top

proc names {objects} {
  set result {}
  foreach object $objects {
    lappend result [get_full_name $object]
  }
  return $result
}

# INPUTS THAT REACH AN OUTPUT
# Before synthesis get_fanin and get_fanout follow the text (warning SDC-002), so a path that
# synthesis would remove still counts. They stop at registers, clear and set pins included.
set outputs [all_outputs]
set output_names [names $outputs]
set starts [get_fanin -to $outputs -startpoints_only]
if {[llength $outputs] == 0 || [llength $starts] == 0} {
  error "port_paths.tcl: no outputs or no start points found in $top"
}
set sources {}
foreach start $starts {
  if {[get_property $start is_port] && [get_property $start direction] eq "input"} {
    lappend sources $start
  }
}

# PATHS
# Each input and output pair is printed with up to eight of the logic cells between them.
set paths 0
foreach source $sources {
  set source_cells [get_fanout -from $source -only_cells]
  foreach end [get_fanout -from $source -endpoints_only] {
    if {[get_full_name $end] ni $output_names} {
      continue
    }
    set end_cells [names [get_fanin -to $end -only_cells]]
    set between {}
    foreach cell $source_cells {
      if {[get_property $cell ref_name] ne "register" && [get_full_name $cell] in $end_cells} {
        lappend between [get_full_name $cell]
      }
    }
    puts "port path: $top [get_full_name $source] -> [get_full_name $end],\
      [llength $between] cells: [lrange $between 0 7]"
    incr paths
  }
}
puts "port paths of $top: $paths ([llength $outputs] output bits, [llength $starts] start points)"
exit [expr {$paths > 0}]
