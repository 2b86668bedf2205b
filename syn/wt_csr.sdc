# Clocks and port budget of wt_csr synthesized alone. Times in picoseconds (ASAP7).
set line_period 2560
set host_period 4000

create_clock -name clk_line -period $line_period [get_ports clk]
create_clock -name clk_host -period $host_period [get_ports clk_host]

# The domains meet only in the crossing FIFOs and handshakes, behind synchronizers.
set_clock_groups -asynchronous -group [get_clocks clk_line] -group [get_clocks clk_host]

# PORTS
# Port delays are given on virtual clocks of the same periods, as for the other units, with the
# 30/70 split of the line units and the 40% budget of the host ports.
create_clock -name clk_line_ports -period $line_period
create_clock -name clk_host_ports -period $host_period
set_clock_groups -asynchronous -group [get_clocks {clk_line clk_line_ports}] \
  -group [get_clocks {clk_host clk_host_ports}]

set host_inputs [get_ports {cq cc_ready link reg_rsp h2c_table c2h_event_ready c2h_capture_ready}]
set host_outputs [get_ports {cq_ready cc reg_req h2c_table_ready c2h_event c2h_capture err_event}]
set line_inputs [get_ports {busy count events armed kill_active story lane_beat verdict}]
set line_outputs [get_ports {twr ver settings arm kill_set kill_clear rule_enable}]

set_input_delay -max [expr {0.4 * $host_period}] -clock clk_host_ports $host_inputs
set_input_delay -min 0 -clock clk_host_ports $host_inputs
set_output_delay -max [expr {0.4 * $host_period}] -clock clk_host_ports $host_outputs
set_output_delay -min 0 -clock clk_host_ports $host_outputs

set_input_delay -max [expr {0.3 * $line_period}] -clock clk_line_ports $line_inputs
set_input_delay -min 0 -clock clk_line_ports $line_inputs
set_output_delay -max [expr {0.7 * $line_period}] -clock clk_line_ports $line_outputs
set_output_delay -min 0 -clock clk_line_ports $line_outputs

# The resets come from the reset synchronizers and the kill pin enters through its own.
set_false_path -from [get_ports {rst_n rst_host_n kill_pin}]
