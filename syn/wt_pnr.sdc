# Clocks and port budgets of a unit laid out alone. Times in picoseconds (ASAP7).
set line_period 2560
set host_period 4000

# The port clk is the line clock except in the DMA units, whose clock is the host clock.
set host_units {wt_dma wt_dma_engine}
set unit [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]

# CLOCKS
# Port delays are given on virtual clocks of the same periods, because the neighbour's registers
# sit on the same clock trees as ours.
create_clock -name clk_line_ports -period $line_period
create_clock -name clk_host_ports -period $host_period

if {[llength [get_ports -quiet clk_host]] > 0} {
  # the register unit, with one port list per domain
  create_clock -name clk_line -period $line_period [get_ports clk]
  create_clock -name clk_host -period $host_period [get_ports clk_host]
  set line_inputs [get_ports {rst_n busy count events armed kill_active story lane_beat verdict}]
  set line_outputs [get_ports {twr ver settings arm kill_set kill_clear rule_enable}]
  set host_inputs [get_ports {rst_host_n cq cc_ready link reg_rsp h2c_table c2h_event_ready \
    c2h_capture_ready}]
  set host_outputs [get_ports {cq_ready cc reg_req h2c_table_ready c2h_event c2h_capture \
    err_event}]

  # The kill pin is asynchronous and enters through its own synchronizer.
  set_false_path -from [get_ports kill_pin]
} elseif {[lsearch -exact $host_units $unit] >= 0} {
  create_clock -name clk_host -period $host_period [get_ports clk]
  set line_inputs {}
  set line_outputs {}
  set host_inputs [all_inputs -no_clocks]
  set host_outputs [all_outputs]
} else {
  create_clock -name clk_line -period $line_period [get_ports clk]
  set line_inputs [all_inputs -no_clocks]
  set line_outputs [all_outputs]
  set host_inputs {}
  set host_outputs {}
}

# Data crosses between the domains only through the crossing FIFOs and handshakes, whose
# synchronizers make the timing of those paths irrelevant.
set_clock_groups -asynchronous -group [get_clocks clk_line*] -group [get_clocks clk_host*]

# PORTS
# A line port gives 30% of the period to the neighbour's side of an input and 70% to the
# neighbour's side of an output, so two units that meet at a port add up to one period. A host
# port gives 40% to the neighbour on either side, the share of the controller and channel ports.
# Minimum delays are 0, as if the neighbour's register switched at its clock edge. The resets
# come from reset synchronizers on the same clocks and are timed as data.
if {[llength $line_inputs] > 0} {
  set_input_delay -max [expr {0.3 * $line_period}] -clock clk_line_ports $line_inputs
  set_input_delay -min 0 -clock clk_line_ports $line_inputs
}
if {[llength $line_outputs] > 0} {
  set_output_delay -max [expr {0.7 * $line_period}] -clock clk_line_ports $line_outputs
  set_output_delay -min 0 -clock clk_line_ports $line_outputs
}
if {[llength $host_inputs] > 0} {
  set_input_delay -max [expr {0.4 * $host_period}] -clock clk_host_ports $host_inputs
  set_input_delay -min 0 -clock clk_host_ports $host_inputs
}
if {[llength $host_outputs] > 0} {
  set_output_delay -max [expr {0.4 * $host_period}] -clock clk_host_ports $host_outputs
  set_output_delay -min 0 -clock clk_host_ports $host_outputs
}

# WINDOW PATH OF THE SCAN ARRAY
# The feed's window write alignment is logic alone between the dispatcher's output register and
# the slices' window registers, so the line period is shared by three layouts: 30 % to the
# dispatcher, 20 % to the alignment in the feed and 50 % to the slice behind its spread input.
if {$unit eq "wt_scan_feed"} {
  set_output_delay -max [expr {0.5 * $line_period}] -clock clk_line_ports [get_ports spread*]
}
if {$unit eq "wt_scan_slice"} {
  set_input_delay -max [expr {0.5 * $line_period}] -clock clk_line_ports [get_ports spread*]
}
