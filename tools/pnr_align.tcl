# The virtual clocks of the port delays take the latency of the clock tree at every later step.
align_virtual_clocks -follow
