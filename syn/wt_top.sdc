# Clocks and port delays of wt_top. Times in picoseconds (ASAP7).
set line_period 2560
set host_period 4000

create_clock -name clk_line -period $line_period [get_ports clk_line]
create_clock -name clk_host -period $host_period [get_ports clk_host]

# Data crosses between the two domains only through the crossing FIFOs and handshakes, whose
# synchronizers make the timing of those paths irrelevant.
set_clock_groups -asynchronous -group [get_clocks clk_line] -group [get_clocks clk_host]

# PORTS
set line_inputs [get_ports {rx0_tdata rx0_tkeep rx0_tvalid rx0_tlast rx0_tuser \
  rx1_tdata rx1_tkeep rx1_tvalid rx1_tlast rx1_tuser ord_tready tod}]
set line_outputs [get_ports {rx0_tready rx1_tready \
  ord_tdata ord_tkeep ord_tvalid ord_tlast ord_tuser}]
set host_inputs [get_ports {cq cc_ready rq_ready rc credit link \
  h2c1_ready h2c2_ready h2c3_ready c2h2 c2h3}]
set host_outputs [get_ports {cq_ready cc rq rc_ready h2c1 h2c2 h2c3 c2h2_ready c2h3_ready}]

set_input_delay -max [expr {0.4 * $line_period}] -clock clk_line $line_inputs
set_input_delay -min [expr {0.05 * $line_period}] -clock clk_line $line_inputs
set_output_delay -max [expr {0.4 * $line_period}] -clock clk_line $line_outputs
set_output_delay -min [expr {0.05 * $line_period}] -clock clk_line $line_outputs

set_input_delay -max [expr {0.4 * $host_period}] -clock clk_host $host_inputs
set_input_delay -min [expr {0.05 * $host_period}] -clock clk_host $host_inputs
set_output_delay -max [expr {0.4 * $host_period}] -clock clk_host $host_outputs
set_output_delay -min [expr {0.05 * $host_period}] -clock clk_host $host_outputs

# The resets and the kill pin are asynchronous and each enters through its own synchronizer.
set_false_path -from [get_ports {rst_line_n rst_host_n kill}]
