# Clock and port budget of one line-domain unit synthesized alone. Times in picoseconds (ASAP7).
set line_period 2560

create_clock -name clk_line -period $line_period [get_ports clk]

# The port delays count from the neighbour's registers, which sit on the same clock tree, so
# they are given on a virtual clock of the same period rather than from the clock port.
create_clock -name clk_line_ports -period $line_period

# A unit boundary gives 30% of the period to the neighbour's side and 70% to ours, on inputs
# and outputs alike, so two units that meet at a port add up to one period.
set port_share 0.3
set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]

set_input_delay -max [expr {$port_share * $line_period}] -clock clk_line_ports $unit_inputs
set_input_delay -min 0 -clock clk_line_ports $unit_inputs
set_output_delay -max [expr {(1.0 - $port_share) * $line_period}] -clock clk_line_ports \
  $unit_outputs
set_output_delay -min 0 -clock clk_line_ports $unit_outputs

# The reset comes from the line reset synchronizer and only reaches asynchronous clears,
# which are timed after the reset tree is built in layout.
set_false_path -from [get_ports rst_n]
