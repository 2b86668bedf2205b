# Clock and port budget of the DMA engine synthesized alone. Times in picoseconds (ASAP7).
set host_period 4000

create_clock -name clk_host -period $host_period [get_ports clk]

# The port delays count from the neighbour's registers, which sit on the same clock tree, so
# they are given on a virtual clock of the same period rather than from the clock port.
create_clock -name clk_host_ports -period $host_period

# A unit boundary gives 30% of the period to the neighbour's side and 70% to ours, on inputs
# and outputs alike, so two units that meet at a port add up to one period.
set port_share 0.3
set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]

set_input_delay -max [expr {$port_share * $host_period}] -clock clk_host_ports $unit_inputs
set_input_delay -min 0 -clock clk_host_ports $unit_inputs
set_output_delay -max [expr {(1.0 - $port_share) * $host_period}] -clock clk_host_ports \
  $unit_outputs
set_output_delay -min 0 -clock clk_host_ports $unit_outputs

# The reset comes from the host reset synchronizer and only reaches asynchronous clears,
# which are timed after the reset tree is built in layout.
set_false_path -from [get_ports rst_n]

# Grants and pops answer the requests of the same cycle, so they are combinational from the
# request and credit inputs, and the read data valid is masked by chan_stop of the same cycle.
# The channels only register these, so the outputs keep the 30% consumer share and the engine
# has 40% of the period on these paths. The valid is bit 294 of rd_data.
set_output_delay -max [expr {$port_share * $host_period}] -clock clk_host_ports \
  [get_ports {rd_grant[*] wr_grant[*] wr_pop[*] rd_data[294]}]
