`verilator_config
// Units read only the fields they need of the shared records. These files keep a waiver of
// the whole rule until their owners list their signals one by one.
lint_off -rule UNUSEDSIGNAL -file "*/wt_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord*.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma*.sv"

// The plus-two helper increments the upper bits alone and drops the carry out of the top.
lint_off -rule UNUSEDSIGNAL -file "*/wt_arb_seq.sv" -match "*'half'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_arb_place.sv" -match "*'half'*"
// The beat map takes the valid bits, stamps and end fields of a symbol group, not its symbols.
lint_off -rule UNUSEDSIGNAL -file "*/wt_disp_map.sv" -match "*'group*'*"

// The rule unit reads the rule version alone.
lint_off -rule UNUSEDSIGNAL -file "*/wt_rule.sv" -match "*'ver'*"
// The match test takes a rule without its re-arm flag and template, and a stage-one record
// whose valid, known, story, start, stamp and bank fields are used around the call.
lint_off -rule UNUSEDSIGNAL -file "*/wt_rule.sv" -match "*'rule'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_rule.sv" -match "*'beat'*"
// H2C0 records are whole 8-byte words, so keep is not read, and the channel's user flag is zero.
lint_off -rule UNUSEDSIGNAL -file "*/wt_csr_loader.sv" -match "*'h2c'*"
// Capture takes neither a story's table versions nor a beat's stamp. A record opens on the story
// record and closes on the last beat or the verdict, so the beat's start and truncation flags
// are not read. The verdict's lane is the capture lane's own.
lint_off -rule UNUSEDSIGNAL -file "*/wt_csr_capture_lane.sv" -match "*'story_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_csr_capture_lane.sv" -match "*'beat_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_csr_capture_lane.sv" -match "*'a1_verdict'*"

// The release assertion of the reset synchronizer samples the chain that the reset clears.
lint_off -rule SYNCASYNCNET -file "*/wt_rst_sync.sv"
// DMA assertions that look one cycle back keep the asynchronous reset in their disable
// condition, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*/wt_dma*.sv"
