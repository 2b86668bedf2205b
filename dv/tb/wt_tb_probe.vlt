`verilator_config

// The probe deposits into line counters between clock edges, beside their clocked assignments
lint_off -rule BLKANDNBLK -file "*wt_csr_line.sv" -match "*count*"
