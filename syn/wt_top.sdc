# Clocks and port delays of wt_top. Times in picoseconds, loads in fF (ASAP7).
set line_period 2560
set host_period 4000

create_clock -name clk_line -period $line_period [get_ports clk_line]
create_clock -name clk_host -period $host_period [get_ports clk_host]

# CLOCK UNCERTAINTY Setup takes the peak-to-peak period jitter of the clock's PLL and 30 ps for the
# variation that the corner libraries leave out: 20 ps of jitter on the line clock from the
# 25GBASE-R PLL and 30 ps on the host clock from the PCIe endpoint's PLL. Hold launches and captures
# on one edge, which jitter does not move apart, so it takes the 20 ps margin alone.
set_clock_uncertainty -setup 50 [get_clocks clk_line]
set_clock_uncertainty -setup 60 [get_clocks clk_host]
set_clock_uncertainty -hold 20 [all_clocks]

# CLOCK CROSSINGS
# Between the domains a path ends either at the first flop of a synchronizer (handshake toggles,
# Gray pointers, levels and reset releases) or at a register that samples a word held since its
# toggle or pointer was launched (the handshake's hold word, the FIFO storage read on the far
# clock). Such a word is taken two far-clock periods or more after the launch, and the bits of a
# Gray pointer must reach their synchronizer within one source period of each other. So every
# path from one domain to the other is bounded by the shorter source period, the line period of
# 2,560 ps, without the latency of either clock, and gets no hold check, because the two clocks
# keep no phase relation.
set_max_delay -ignore_clock_latency $line_period -from [get_clocks clk_line] \
  -to [get_clocks clk_host]
set_max_delay -ignore_clock_latency $line_period -from [get_clocks clk_host] \
  -to [get_clocks clk_line]
set_false_path -hold -from [get_clocks clk_line] -to [get_clocks clk_host]
set_false_path -hold -from [get_clocks clk_host] -to [get_clocks clk_line]

# PORTS
set line_inputs [get_ports {rx0_tdata rx0_tkeep rx0_tvalid rx0_tlast rx0_tuser \
  rx1_tdata rx1_tkeep rx1_tvalid rx1_tlast rx1_tuser ord_tready tod}]
set line_outputs [get_ports {rx0_tready rx1_tready \
  ord_tdata ord_tkeep ord_tvalid ord_tlast ord_tuser}]
set host_inputs [get_ports {cq cc_ready rq_ready rc credit link \
  h2c1_ready h2c2_ready h2c3_ready c2h2 c2h3}]
set host_outputs [get_ports {cq_ready cc rq rc_ready h2c1 h2c2 h2c3 c2h2_ready c2h3_ready}]

# Outside the design the MACs, the order stream's receiver and the PCIe endpoint controller take
# 40% of the period on their side of each port, and the design takes the other 60%.
set_input_delay -max [expr {0.4 * $line_period}] -clock clk_line $line_inputs
set_input_delay -min [expr {0.05 * $line_period}] -clock clk_line $line_inputs
set_output_delay -max [expr {0.4 * $line_period}] -clock clk_line $line_outputs
set_output_delay -min [expr {0.05 * $line_period}] -clock clk_line $line_outputs

set_input_delay -max [expr {0.4 * $host_period}] -clock clk_host $host_inputs
set_input_delay -min [expr {0.05 * $host_period}] -clock clk_host $host_inputs
set_output_delay -max [expr {0.4 * $host_period}] -clock clk_host $host_outputs
set_output_delay -min [expr {0.05 * $host_period}] -clock clk_host $host_outputs

# PORT LOADS AND SLEWS
# An output drives the neighbour's port buffer (BUFx2, 0.5 to 0.6 fF) over some 25 um of wire at
# 0.17 fF/um, 5 fF in all, and at least that buffer pin, 0.5 fF. An input has the slew of such a
# buffer driving 5 fF, 46 ps at the slow corner, so 50 ps late and 10 ps early.
set_load -max 5.0 [all_outputs]
set_load -min 0.5 [all_outputs]
set_input_transition -max 50 [all_inputs -no_clocks]
set_input_transition -min 10 [all_inputs -no_clocks]

# The resets and the kill pin are asynchronous and each enters through its own synchronizer.
set_false_path -from [get_ports {rst_line_n rst_host_n kill}]
