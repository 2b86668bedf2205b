`verilator_config
// The plus-two helper increments the upper bits alone and drops the carry out of the top.
lint_off -rule UNUSEDSIGNAL -file "*/wt_arb_window.sv" -match "*'half'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_arb_place.sv" -match "*'half'*"
// The beat map takes the valid bits, stamps and end fields of a symbol group, not its symbols.
lint_off -rule UNUSEDSIGNAL -file "*/wt_disp_map.sv" -match "*'group*'*"

// The rule unit reads the rule version alone.
lint_off -rule UNUSEDSIGNAL -file "*/wt_rule_fire.sv" -match "*'ver'*"
// The match test takes a rule without its re-arm flag and template.
lint_off -rule UNUSEDSIGNAL -file "*/wt_rule_group.sv" -match "*'rule'*"
// H2C0 records are whole 8-byte words, so keep is not read, and the channel's user flag is zero.
lint_off -rule UNUSEDSIGNAL -file "*/wt_csr_loader.sv" -match "*'h2c'*"
// Capture takes neither a story's table versions nor a beat's stamp. A record opens on the story
// record and closes on the last beat or the verdict, so the beat's start and truncation flags
// are not read. The verdict's lane is the capture lane's own.
lint_off -rule UNUSEDSIGNAL -file "*/wt_csr_capture_lane.sv" -match "*'story_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_csr_capture_lane.sv" -match "*'beat_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_csr_capture_lane.sv" -match "*'a1_verdict'*"

// The order log takes neither an entry's pending flag nor its one-shot, first and retracted flags.
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord_pkg.sv" -match "*'entry'*"
// Each unit reads the one table version bit that selects its own bank.
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord_beats.sv" -match "*'ver'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord_map.sv" -match "*'ver'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord_start.sv" -match "*'ver'*"
// A log record of an arriving fire carries neither its mode nor its retraction cycle.
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord_expand.sv" -match "*'arriving'*"
// The start stage reads the story cap, second cap and order number base of the settings. The
// kind check reads the entry's story number and retracted flag alone.
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord_start.sv" -match "*'settings'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord_start.sv" -match "*'entry'*"
// The first-word address takes only the candidate's table version and template. Record
// bookkeeping reads the flags of the head beat, not its data and keep. Start and end records
// on the port leave out the record number, and end records the replay flag. The patch takes
// only the resolved trigger time of an entry.
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord_stream.sv" -match "*'first_candidate'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord_stream.sv" -match "*'head'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord_stream.sv" -match "*'first_pending'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord_stream.sv" -match "*'end_pending'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_ord_stream.sv" -match "*'resolved'*"

// Each DMA unit reads only the link fields it needs: the payload size, the read size, the
// link and bus-master state, or the MSI-X enable and mask.
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_c2h_fill.sv" -match "*'link'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_h2c.sv" -match "*'link'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_msix.sv" -match "*'link'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_eng_req.sv" -match "*'link'*"
// The writeback address is 8-byte aligned, so its low three bits are not read.
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_c2h.sv" -match "*'wb_addr'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_h2c.sv" -match "*'wb_addr'*"
// The skid count qualifies a held C2H beat, so its valid bit is not read. A C2H record ends
// on the stream's last beat, so the descriptor EOP flag is not read. Only C2H writes a status
// record per descriptor, so H2C does not read the descriptor index.
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_c2h_fill.sv" -match "*'beat'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_c2h.sv" -match "*'desc_eop'*"
// The channel state and RUN reach C2H buffer filling for the port assertions of C2H2 and C2H3
// alone, so the record channels leave them unread.
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_c2h_fill.sv" -match "*'run'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_c2h_fill.sv" -match "*'state'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_h2c.sv" -match "*'desc_index'*"
// A completion looks up a tag's state, generation, owner and progress, not its drain flag or timer.
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_eng_cpl.sv" -match "*'s1_entry'*"
// The drain queue does not hold an issued read's length, and the tag table neither its last
// offset nor its descriptor flag.
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_eng_drain.sv" -match "*'issue'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_eng_tags.sv" -match "*'issue'*"
// The assertion helpers take the channel number as an int and compare its low bits.
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_eng_drain.sv" -match "*'c'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_eng_tags.sv" -match "*'c'*"
// The grant already implies a request's valid bit.
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_eng_req.sv" -match "*'read'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_eng_req.sv" -match "*'write'*"
// A table dword is written when its first byte enable is set, so the other enables are not read.
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_msix.sv" -match "*'table_be'*"
// The length check reads the length field of a descriptor. The descriptor beat strobe
// qualifies read data, so its valid, channel, kind and boundary flags are not read.
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_ring.sv" -match "*'d'*"
lint_off -rule UNUSEDSIGNAL -file "*/wt_dma_ring.sv" -match "*'rd_data'*"

// The release assertion of the reset synchronizer samples the chain that the reset clears.
lint_off -rule SYNCASYNCNET -file "*/wt_rst_sync.sv"
// DMA assertions that look one cycle back keep the asynchronous reset in their disable
// condition, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*/wt_dma*.sv"
