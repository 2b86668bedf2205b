`verilator_config
// Units read only the fields they need of the shared records.
lint_off -rule UNUSEDSIGNAL
// The release assertion of the reset synchronizer samples the chain that the reset clears.
lint_off -rule SYNCASYNCNET -file "*/wt_rst_sync.sv"
// DMA assertions that look one cycle back keep the asynchronous reset in their disable
// condition, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*/wt_dma*.sv"
