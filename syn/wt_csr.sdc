# Clocks and port budget of wt_csr synthesized alone. Times in picoseconds, loads in fF (ASAP7).
set line_period 2560
set host_period 4000

create_clock -name clk_line -period $line_period [get_ports clk]
create_clock -name clk_host -period $host_period [get_ports clk_host]

# Port delays are given on virtual clocks of the same periods, as for the other units.
create_clock -name clk_line_ports -period $line_period
create_clock -name clk_host_ports -period $host_period

# CLOCK UNCERTAINTY Setup takes the peak-to-peak period jitter of the clock's PLL and 30 ps for the
# variation that the corner libraries leave out: 20 ps of jitter on the line clock from the
# 25GBASE-R PLL and 30 ps on the host clock from the PCIe endpoint's PLL. Hold launches and captures
# on one edge, which jitter does not move apart, so it takes the 20 ps margin alone.
set_clock_uncertainty -setup 50 [get_clocks {clk_line clk_line_ports}]
set_clock_uncertainty -setup 60 [get_clocks {clk_host clk_host_ports}]
set_clock_uncertainty -hold 20 [all_clocks]

# CLOCK CROSSINGS
# Between the domains a path ends either at the first flop of a synchronizer (handshake toggles,
# Gray pointers, levels and reset releases) or at a register that samples a word held since its
# toggle or pointer was launched (the handshake's hold word, the FIFO storage read on the far
# clock). Such a word is taken two far-clock periods or more after the launch, and the bits of a
# Gray pointer must reach their synchronizer within one source period of each other. So every
# path from one domain to the other, port clocks included, is bounded by the shorter source
# period, the line period of 2,560 ps, without the latency of either clock, and gets no hold
# check, because the two clocks keep no phase relation.
set line_clocks [get_clocks {clk_line clk_line_ports}]
set host_clocks [get_clocks {clk_host clk_host_ports}]
set_max_delay -ignore_clock_latency $line_period -from $line_clocks -to $host_clocks
set_max_delay -ignore_clock_latency $line_period -from $host_clocks -to $line_clocks
set_false_path -hold -from $line_clocks -to $host_clocks
set_false_path -hold -from $host_clocks -to $line_clocks

# PORTS
# A port gives 30% of the period to the neighbour's side of an input and 70% to the neighbour's
# side of an output, on the line and the host clock alike, so two units that meet at a port add
# up to one period.
set port_share 0.3
set host_inputs [get_ports {cq cc_ready link reg_rsp h2c_table c2h_event_ready c2h_capture_ready}]
set host_outputs [get_ports {cq_ready cc reg_req h2c_table_ready c2h_event c2h_capture err_event}]
set line_inputs [get_ports {busy count events armed kill_active story lane_beat verdict}]
set line_outputs [get_ports {twr ver settings arm kill_set kill_clear rule_enable}]

set_input_delay -max [expr {$port_share * $host_period}] -clock clk_host_ports $host_inputs
set_input_delay -min 0 -clock clk_host_ports $host_inputs
set_output_delay -max [expr {(1.0 - $port_share) * $host_period}] -clock clk_host_ports \
  $host_outputs
set_output_delay -min 0 -clock clk_host_ports $host_outputs

set_input_delay -max [expr {$port_share * $line_period}] -clock clk_line_ports $line_inputs
set_input_delay -min 0 -clock clk_line_ports $line_inputs
set_output_delay -max [expr {(1.0 - $port_share) * $line_period}] -clock clk_line_ports \
  $line_outputs
set_output_delay -min 0 -clock clk_line_ports $line_outputs

# PORT LOADS AND SLEWS
# An output drives the neighbour's port buffer (BUFx2, 0.5 to 0.6 fF) over some 25 um of wire at
# 0.17 fF/um, 5 fF in all, and at least that buffer pin, 0.5 fF. An input has the slew of such a
# buffer driving 5 fF, 46 ps at the slow corner, so 50 ps late and 10 ps early.
set_load -max 5.0 [all_outputs]
set_load -min 0.5 [all_outputs]
set_input_transition -max 50 [all_inputs -no_clocks]
set_input_transition -min 10 [all_inputs -no_clocks]

# The resets come from the reset synchronizers and the kill pin enters through its own.
set_false_path -from [get_ports {rst_n rst_host_n kill_pin}]
