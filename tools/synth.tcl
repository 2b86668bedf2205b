# Synthesis of one top at the slow corner with a timing report.
# Arguments: top, file list, constraints, output folder, then liberty files.
lassign $argv top file_list sdc out_dir
set libs [lrange $argv 4 end]
file mkdir $out_dir

read_liberty $libs
set files {}
set defines {}
foreach line [split [read [open $file_list]] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line]} {
    continue
  }
  if {[string match "+define+*" $line]} {
    lappend defines [string range $line 8 end]
    continue
  }
  lappend files $line
}
set read_args [list -top $top]
foreach define $defines {
  lappend read_args -define $define
}
read_rtl {*}$read_args {*}$files
link_design $top
read_sdc $sdc
synthesize -effort medium -goal speed
write_verilog $out_dir/$top.v
report_design_area > $out_dir/area.rpt
report_checks -path_count 20 > $out_dir/timing.rpt
report_wns > $out_dir/wns.rpt
report_tns >> $out_dir/wns.rpt
report_worst_slack -min >> $out_dir/wns.rpt
