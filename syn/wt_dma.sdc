# Clock and port budget of the DMA unit synthesized alone, on the host clock. Times in picoseconds.
set host_period 4000

create_clock -name clk_host -period $host_period [get_ports clk]

# Port delays are given on a virtual clock of the same period, as for the other units.
create_clock -name clk_host_ports -period $host_period

# The controller, the completer and the channel ports each take 40% of the period on their side.
set port_share 0.4
set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]

set_input_delay -max [expr {$port_share * $host_period}] -clock clk_host_ports $unit_inputs
set_input_delay -min 0 -clock clk_host_ports $unit_inputs
set_output_delay -max [expr {$port_share * $host_period}] -clock clk_host_ports $unit_outputs
set_output_delay -min 0 -clock clk_host_ports $unit_outputs

# The reset comes from the host reset synchronizer and only reaches asynchronous clears.
set_false_path -from [get_ports rst_n]
