# TIMING MODE PER CORNER
# The port delays are given on virtual clocks that take the latency of the clock tree. In one
# mode for both corners such a clock would take its early latency from the fast tree and its
# late one from the slow tree, so an output would be checked for hold at BC against the slow
# tree and for setup at WC against the fast one. Each corner is timed in a mode of its own, with
# the same constraints, so that the port clocks follow the tree of that corner. The stages write
# one mode's constraints, and every stage builds the modes again after it has loaded the design.
set scene_names [lmap scene [get_scenes *] {get_name $scene}]
if {[lsearch -exact $scene_names BC] < 0} {
  set read_files [lmap library [get_libs *] {get_property $library filename}]
  foreach corner $::env(WT_CORNERS) {
    foreach file $::env(${corner}_LIB_FILES) {
      if {[lsearch -exact $read_files $file] < 0} {
        read_liberty $file
        lappend read_files $file
      }
    }
  }

  # libraries of a corner by name
  proc wt_corner_libraries {corner} {
    set names {}
    foreach library [get_libs *] {
      if {[lsearch -exact $::env(${corner}_LIB_FILES) [get_property $library filename]] >= 0} {
        lappend names [get_name $library]
      }
    }
    return $names
  }

  # The first mode takes the place of the loaded one and drops its constraints, so they are
  # written out and read into each mode.
  set constraints [file join $::env(OBJECTS_DIR) corner_modes.sdc]
  write_sdc $constraints
  foreach corner $::env(WT_CORNERS) {
    set_mode $corner
    read_sdc -mode $corner $constraints
    define_scene $corner -mode $corner -liberty [wt_corner_libraries $corner]
  }
  source $::env(PLATFORM_DIR)/setRC.tcl

  # The port clocks of each mode follow its own tree.
  foreach corner $::env(WT_CORNERS) {
    set_mode $corner
    source $::env(WT_PORT_CLOCKS_TCL)
  }
  set_mode [lindex $::env(WT_CORNERS) 0]
}

# The flow's own reports take a corner at a time once there are several.
set ::env(CORNERS) $::env(WT_CORNERS)
