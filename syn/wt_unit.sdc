# Clock and port budget of one line-domain unit synthesized alone. Times in picoseconds, loads in
# fF (ASAP7).
set line_period 2560

create_clock -name clk_line -period $line_period [get_ports clk]

# The port delays count from the neighbour's registers, which sit on the same clock tree, so
# they are given on a virtual clock of the same period rather than from the clock port.
create_clock -name clk_line_ports -period $line_period

# Setup takes 20 ps of peak-to-peak period jitter of the 25GBASE-R PLL and 30 ps for the
# variation that the corner libraries leave out. Hold launches and captures on one edge, which
# jitter does not move apart, so it takes the 20 ps margin alone.
set_clock_uncertainty -setup 50 [get_clocks {clk_line clk_line_ports}]
set_clock_uncertainty -hold 20 [get_clocks {clk_line clk_line_ports}]

# A unit boundary gives 30% of the period to the neighbour's side of an input and 70% to the
# neighbour's side of an output, so two units that meet at a port add up to one period.
set port_share 0.3
set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]

set_input_delay -max [expr {$port_share * $line_period}] -clock clk_line_ports $unit_inputs
set_input_delay -min 0 -clock clk_line_ports $unit_inputs
set_output_delay -max [expr {(1.0 - $port_share) * $line_period}] -clock clk_line_ports \
  $unit_outputs
set_output_delay -min 0 -clock clk_line_ports $unit_outputs

# An output drives the neighbour's port buffer (BUFx2, 0.5 to 0.6 fF) over some 25 um of wire at
# 0.17 fF/um, 5 fF in all, and at least that buffer pin, 0.5 fF. An input has the slew of such a
# buffer driving 5 fF, 46 ps at the slow corner, so 50 ps late and 10 ps early.
set_load -max 5.0 $unit_outputs
set_load -min 0.5 $unit_outputs
set_input_transition -max 50 $unit_inputs
set_input_transition -min 10 $unit_inputs

# The reset comes from the line reset synchronizer and only reaches asynchronous clears,
# which are timed after the reset tree is built in layout.
set_false_path -from [get_ports rst_n]
