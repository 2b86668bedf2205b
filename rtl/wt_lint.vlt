`verilator_config
// Units read only the fields they need of the shared records, and the top's DMA-side inputs
// have no reader while the DMA engine is not in the build. These files keep a waiver of the
// whole rule until their owners list their signals one by one.
lint_off -rule UNUSEDSIGNAL -file "*/wt_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_top.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_rx.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_time.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_scan*.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_eq.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_rule.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord*.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_csr*.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_cdc_*.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma*.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_sync.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_rst_sync.sv"

// The plus-two helper increments the upper bits alone and drops the carry out of the top.
lint_off -rule UNUSEDSIGNAL -file "*/wt_arb_seq.sv" -match "*'half'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_arb_place.sv" -match "*'half'*"
// The beat map takes the valid bits, stamps and end fields of a symbol group, not its symbols.
lint_off -rule UNUSEDSIGNAL -file "*/wt_disp_map.sv" -match "*'group*'*"

// The release assertion of the reset synchronizer samples the chain that the reset clears.
lint_off -rule SYNCASYNCNET -file "*/wt_rst_sync.sv"
