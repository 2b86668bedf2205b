# Unit and top-level tests: name, top module, sources and run arguments of each.

PKG := rtl/wt_pkg.sv dv/unit/wt_lint.vlt

TESTS += unit_wt_dispeq
TOP_unit_wt_dispeq := tb_wt_dispeq
SRC_unit_wt_dispeq := $(PKG) rtl/wt_disp_d2.sv rtl/wt_disp_map.sv rtl/wt_disp_plan.sv rtl/wt_disp_lane.sv rtl/wt_disp.sv rtl/wt_eq.sv dv/unit/tb_wt_dispeq.sv
ARGS_unit_wt_dispeq := +seed=1

# depth-2 table-write records with addresses outside the table
TESTS += unit_wt_dispeq_d2_range
TOP_unit_wt_dispeq_d2_range := tb_wt_dispeq
SRC_unit_wt_dispeq_d2_range := $(SRC_unit_wt_dispeq)
BIN_unit_wt_dispeq_d2_range := unit_wt_dispeq
ARGS_unit_wt_dispeq_d2_range := +seed=1 +mode=d2_range


TESTS += unit_wt_rule
TOP_unit_wt_rule := tb_wt_rule
SRC_unit_wt_rule := $(PKG) rtl/wt_rule_group.sv rtl/wt_rule_fire.sv rtl/wt_rule.sv dv/unit/tb_wt_rule.sv
ARGS_unit_wt_rule := +seed=1

TESTS += unit_wt_ord
TOP_unit_wt_ord := tb_wt_ord
SRC_unit_wt_ord := $(PKG) rtl/wt_sync.sv rtl/wt_ram_1r1w.sv rtl/wt_ord_pkg.sv rtl/wt_ord_map.sv \
  rtl/wt_ord_lowest.sv rtl/wt_ord_intake.sv rtl/wt_ord_expand.sv rtl/wt_ord_queue.sv rtl/wt_ord_start.sv \
  rtl/wt_ord_beats.sv rtl/wt_ord_stream.sv rtl/wt_ord_unret.sv rtl/wt_ord.sv dv/unit/tb_wt_ord.sv
ARGS_unit_wt_ord := +seed=1

TESTS += unit_wt_time
TOP_unit_wt_time := tb_wt_time
SRC_unit_wt_time := $(PKG) rtl/wt_ram_1r1w.sv rtl/wt_time.sv dv/unit/tb_wt_time.sv
ARGS_unit_wt_time := +seed=1

TESTS += unit_wt_rx
TOP_unit_wt_rx := tb_wt_rx
SRC_unit_wt_rx := $(PKG) rtl/wt_rx.sv dv/unit/tb_wt_rx.sv
ARGS_unit_wt_rx := +seed=1

TESTS += unit_wt_norm
TOP_unit_wt_norm := tb_wt_norm
SRC_unit_wt_norm := $(PKG) rtl/wt_norm.sv dv/unit/tb_wt_norm.sv
ARGS_unit_wt_norm := +seed=1

TESTS += unit_wt_csr
TOP_unit_wt_csr := tb_wt_csr
SRC_unit_wt_csr := $(PKG) rtl/wt_sync.sv rtl/wt_rst_sync.sv rtl/wt_ram_1r1w.sv rtl/wt_ram_2clk.sv rtl/wt_cdc_fifo.sv \
  rtl/wt_cdc_handshake.sv rtl/wt_csr_loader.sv rtl/wt_csr_events.sv rtl/wt_csr_host.sv rtl/wt_csr_line.sv \
  rtl/wt_csr_capture_lane.sv rtl/wt_csr_capture_host.sv rtl/wt_csr_capture.sv rtl/wt_csr_reset.sv rtl/wt_csr.sv dv/unit/tb_wt_csr.sv
ARGS_unit_wt_csr := +seed=1

# event records waiting in the FIFO while EVENT_DMA is set and C2H0 takes no beat
TESTS += unit_wt_csr_event_wait
TOP_unit_wt_csr_event_wait := tb_wt_csr
SRC_unit_wt_csr_event_wait := $(SRC_unit_wt_csr)
BIN_unit_wt_csr_event_wait := unit_wt_csr
ARGS_unit_wt_csr_event_wait := +seed=1 +mode=event_wait

TESTS += unit_wt_arb
TOP_unit_wt_arb := tb_wt_arb
SRC_unit_wt_arb := $(PKG) rtl/wt_arb_run.sv rtl/wt_arb_gap.sv rtl/wt_arb_cmp.sv rtl/wt_arb_place.sv rtl/wt_arb_slots.sv rtl/wt_arb_events.sv rtl/wt_arb_window.sv rtl/wt_arb_seq.sv rtl/wt_arb.sv dv/unit/tb_wt_arb.sv
ARGS_unit_wt_arb := +seed=1

TESTS += unit_wt_dma_engine
TOP_unit_wt_dma_engine := tb_wt_dma_engine
SRC_unit_wt_dma_engine := $(PKG) rtl/wt_dma_eng_pkg.sv rtl/wt_ram_1r1w.sv rtl/wt_dma_eng_tags.sv rtl/wt_dma_eng_cpl.sv \
  rtl/wt_dma_eng_drain.sv rtl/wt_dma_eng_req.sv rtl/wt_dma_engine.sv dv/unit/tb_wt_dma_engine.sv
ARGS_unit_wt_dma_engine := +seed=1

# Whole DMA unit: engine and channels against the PCIe controller and host memory model
TESTS += unit_wt_dma
TOP_unit_wt_dma := tb_wt_dma
SRC_unit_wt_dma := $(PKG) rtl/wt_ram_1r1w.sv rtl/wt_dma_eng_pkg.sv rtl/wt_dma_eng_req.sv rtl/wt_dma_eng_tags.sv \
  rtl/wt_dma_eng_cpl.sv rtl/wt_dma_eng_drain.sv rtl/wt_dma_engine.sv rtl/wt_dma_ring.sv rtl/wt_dma_fifo.sv rtl/wt_dma_hold.sv \
  rtl/wt_dma_narrow.sv rtl/wt_dma_gather.sv rtl/wt_dma_irq.sv rtl/wt_dma_h2c.sv rtl/wt_dma_c2h_fill.sv rtl/wt_dma_c2h.sv \
  rtl/wt_dma_msix.sv rtl/wt_dma_regs.sv rtl/wt_dma.sv dv/unit/tb_wt_dma.sv
ARGS_unit_wt_dma := +seed=1

# throughput at 1 us read latency, both directions at once
TESTS += unit_wt_dma_perf
TOP_unit_wt_dma_perf := tb_wt_dma
SRC_unit_wt_dma_perf := $(SRC_unit_wt_dma)
BIN_unit_wt_dma_perf := unit_wt_dma
ARGS_unit_wt_dma_perf := +seed=1 +mode=perf

# throughput of H2C1 alone and of C2H2 alone through their 256-bit ports
TESTS += unit_wt_dma_perf_h2c1
TOP_unit_wt_dma_perf_h2c1 := tb_wt_dma
SRC_unit_wt_dma_perf_h2c1 := $(SRC_unit_wt_dma)
BIN_unit_wt_dma_perf_h2c1 := unit_wt_dma
ARGS_unit_wt_dma_perf_h2c1 := +seed=1 +mode=perf_h2c1

TESTS += unit_wt_dma_perf_c2h2
TOP_unit_wt_dma_perf_c2h2 := tb_wt_dma
SRC_unit_wt_dma_perf_c2h2 := $(SRC_unit_wt_dma)
BIN_unit_wt_dma_perf_c2h2 := unit_wt_dma
ARGS_unit_wt_dma_perf_c2h2 := +seed=1 +mode=perf_c2h2

# one FIFO port streaming alone at 1 us read latency: C2H2 into 1 KB buffers and into the smallest
# buffers of the specification, H2C1 from the shortest descriptors of the specification at the
# reset value of QUOTA and at 32
TESTS += unit_wt_dma_stream_c2h2
TOP_unit_wt_dma_stream_c2h2 := tb_wt_dma
SRC_unit_wt_dma_stream_c2h2 := $(SRC_unit_wt_dma)
BIN_unit_wt_dma_stream_c2h2 := unit_wt_dma
ARGS_unit_wt_dma_stream_c2h2 := +seed=1 +mode=stream_c2h2 +buffer=1024 +stream=24576

TESTS += unit_wt_dma_stream_c2h2_800
TOP_unit_wt_dma_stream_c2h2_800 := tb_wt_dma
SRC_unit_wt_dma_stream_c2h2_800 := $(SRC_unit_wt_dma)
BIN_unit_wt_dma_stream_c2h2_800 := unit_wt_dma
ARGS_unit_wt_dma_stream_c2h2_800 := +seed=1 +mode=stream_c2h2 +buffer=800 +stream=16384 +wb=1

# C2H2 alone, 256 KB in 4 KB packets at 1 us read latency into buffers of 256, 512 and 1,024 bytes.
# The rate is printed and not checked, and the data and write-backs are checked as in every mode.
TESTS += unit_wt_dma_perf_c2h2_small
TOP_unit_wt_dma_perf_c2h2_small := tb_wt_dma
SRC_unit_wt_dma_perf_c2h2_small := $(SRC_unit_wt_dma)
BIN_unit_wt_dma_perf_c2h2_small := unit_wt_dma
ARGS_unit_wt_dma_perf_c2h2_small := +seed=1 +mode=perf_c2h2_small +buffer=256 +stream=262144

TESTS += unit_wt_dma_perf_c2h2_small_512
TOP_unit_wt_dma_perf_c2h2_small_512 := tb_wt_dma
SRC_unit_wt_dma_perf_c2h2_small_512 := $(SRC_unit_wt_dma)
BIN_unit_wt_dma_perf_c2h2_small_512 := unit_wt_dma
ARGS_unit_wt_dma_perf_c2h2_small_512 := +seed=1 +mode=perf_c2h2_small +buffer=512 +stream=262144

TESTS += unit_wt_dma_perf_c2h2_small_1k
TOP_unit_wt_dma_perf_c2h2_small_1k := tb_wt_dma
SRC_unit_wt_dma_perf_c2h2_small_1k := $(SRC_unit_wt_dma)
BIN_unit_wt_dma_perf_c2h2_small_1k := unit_wt_dma
ARGS_unit_wt_dma_perf_c2h2_small_1k := +seed=1 +mode=perf_c2h2_small +buffer=1024 +stream=262144

TESTS += unit_wt_dma_stream_h2c1
TOP_unit_wt_dma_stream_h2c1 := tb_wt_dma
SRC_unit_wt_dma_stream_h2c1 := $(SRC_unit_wt_dma)
BIN_unit_wt_dma_stream_h2c1 := unit_wt_dma
ARGS_unit_wt_dma_stream_h2c1 := +seed=1 +mode=stream_h2c1 +len=800 +descs=21 +quota=16

TESTS += unit_wt_dma_stream_h2c1_q32
TOP_unit_wt_dma_stream_h2c1_q32 := tb_wt_dma
SRC_unit_wt_dma_stream_h2c1_q32 := $(SRC_unit_wt_dma)
BIN_unit_wt_dma_stream_h2c1_q32 := unit_wt_dma
ARGS_unit_wt_dma_stream_h2c1_q32 := +seed=1 +mode=stream_h2c1 +len=800 +descs=32 +quota=32

# C2H0 with IRQ_EN, WB_EN and a count threshold of 1, RUN cleared while records arrive and set
# again, eight times: one vector 4 message for each write-back of an IRQ descriptor
TESTS += unit_wt_dma_irq_stop
TOP_unit_wt_dma_irq_stop := tb_wt_dma
SRC_unit_wt_dma_irq_stop := $(SRC_unit_wt_dma)
BIN_unit_wt_dma_irq_stop := unit_wt_dma
ARGS_unit_wt_dma_irq_stop := +seed=1 +mode=irq_stop

# max_read falling while H2C1 and H2C2 stream, and max_payload falling while C2H2 and C2H3 stream
TESTS += unit_wt_dma_read_size
TOP_unit_wt_dma_read_size := tb_wt_dma
SRC_unit_wt_dma_read_size := $(SRC_unit_wt_dma)
BIN_unit_wt_dma_read_size := unit_wt_dma
ARGS_unit_wt_dma_read_size := +seed=1 +mode=read_size

TESTS += unit_wt_dma_write_size
TOP_unit_wt_dma_write_size := tb_wt_dma
SRC_unit_wt_dma_write_size := $(SRC_unit_wt_dma)
BIN_unit_wt_dma_write_size := unit_wt_dma
ARGS_unit_wt_dma_write_size := +seed=1 +mode=write_size

KNOWN_FAIL :=

# DMA channel side against the behavioural engine of the testbench
TESTS += unit_wt_dma_chan
TOP_unit_wt_dma_chan := tb_wt_dma_chan
SRC_unit_wt_dma_chan := $(PKG) rtl/wt_ram_1r1w.sv rtl/wt_dma_ring.sv rtl/wt_dma_fifo.sv rtl/wt_dma_hold.sv rtl/wt_dma_narrow.sv \
  rtl/wt_dma_gather.sv rtl/wt_dma_irq.sv rtl/wt_dma_h2c.sv rtl/wt_dma_c2h_fill.sv rtl/wt_dma_c2h.sv rtl/wt_dma_msix.sv \
  rtl/wt_dma_regs.sv rtl/wt_dma.sv dv/unit/tb_wt_dma_engine_model.sv dv/unit/tb_wt_dma_chan.sv
ARGS_unit_wt_dma_chan := +seed=1
TESTS += unit_wt_ram
TOP_unit_wt_ram := tb_wt_ram
SRC_unit_wt_ram := rtl/wt_ram_sp.sv rtl/wt_ram_1r1w.sv rtl/wt_ram_2clk.sv dv/unit/tb_wt_ram.sv
ARGS_unit_wt_ram := +seed=1

# the wrappers' macro branch on the macro models
TESTS += unit_wt_ram_macro
TOP_unit_wt_ram_macro := tb_wt_ram
SRC_unit_wt_ram_macro := dv/macros/wt_macros_on.svh $(wildcard dv/macros/*.sv) rtl/wt_ram_sp.sv \
  rtl/wt_ram_1r1w.sv rtl/wt_ram_2clk.sv dv/unit/tb_wt_ram.sv
ARGS_unit_wt_ram_macro := +seed=1
