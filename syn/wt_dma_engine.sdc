# Clock and port budget of the DMA engine synthesized alone. Times in picoseconds, loads in fF
# (ASAP7).
set host_period 4000

create_clock -name clk_host -period $host_period [get_ports clk]

# The port delays count from the neighbour's registers, which sit on the same clock tree, so
# they are given on a virtual clock of the same period rather than from the clock port.
create_clock -name clk_host_ports -period $host_period

# Setup takes 30 ps of peak-to-peak period jitter of the PCIe endpoint's PLL and 30 ps for the
# variation that the corner libraries leave out. Hold launches and captures on one edge, which
# jitter does not move apart, so it takes the 20 ps margin alone.
set_clock_uncertainty -setup 60 [get_clocks {clk_host clk_host_ports}]
set_clock_uncertainty -hold 20 [get_clocks {clk_host clk_host_ports}]

# A unit boundary gives 30% of the period to the neighbour's side of an input and 70% to the
# neighbour's side of an output, so two units that meet at a port add up to one period.
set port_share 0.3
set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]

set_input_delay -max [expr {$port_share * $host_period}] -clock clk_host_ports $unit_inputs
set_input_delay -min 0 -clock clk_host_ports $unit_inputs
set_output_delay -max [expr {(1.0 - $port_share) * $host_period}] -clock clk_host_ports \
  $unit_outputs
set_output_delay -min 0 -clock clk_host_ports $unit_outputs

# An output drives the neighbour's port buffer (BUFx2, 0.5 to 0.6 fF) over some 25 um of wire at
# 0.17 fF/um, 5 fF in all, and at least that buffer pin, 0.5 fF. An input has the slew of such a
# buffer driving 5 fF, 46 ps at the slow corner, so 50 ps late and 10 ps early.
set_load -max 5.0 $unit_outputs
set_load -min 0.5 $unit_outputs
set_input_transition -max 50 $unit_inputs
set_input_transition -min 10 $unit_inputs

# The reset comes from the host reset synchronizer and only reaches asynchronous clears,
# which are timed after the reset tree is built in layout.
set_false_path -from [get_ports rst_n]

# Grants and pops answer the requests of the same cycle, so they are combinational from the
# request and credit inputs, and the read data valid is masked by chan_stop of the same cycle.
# The channels only register these, so the outputs keep the 30% consumer share and the engine
# has 40% of the period on these paths. The valid is bit 294 of rd_data.
set_output_delay -max [expr {$port_share * $host_period}] -clock clk_host_ports \
  [get_ports {rd_grant[*] wr_grant[*] wr_pop[*] rd_data[294]}]
