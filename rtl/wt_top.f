rtl/wt_pkg.sv
rtl/wt_dma_eng_pkg.sv
rtl/wt_ord_pkg.sv
rtl/wt_sync.sv
rtl/wt_rst_sync.sv
rtl/wt_ram_sp.sv
rtl/wt_ram_1r1w.sv
rtl/wt_ram_2clk.sv
rtl/wt_time.sv
rtl/wt_rx.sv
rtl/wt_arb_run.sv
rtl/wt_arb_gap.sv
rtl/wt_arb_cmp.sv
rtl/wt_arb_place.sv
rtl/wt_arb_slots.sv
rtl/wt_arb_events.sv
rtl/wt_arb_window.sv
rtl/wt_arb_seq.sv
rtl/wt_arb.sv
rtl/wt_norm.sv
rtl/wt_disp_d2.sv
rtl/wt_disp_map.sv
rtl/wt_disp_plan.sv
rtl/wt_disp_lane.sv
rtl/wt_disp.sv
rtl/wt_scan_engine.sv
rtl/wt_scan_copy.sv
rtl/wt_scan_result.sv
rtl/wt_scan_slice.sv
rtl/wt_scan_feed.sv
rtl/wt_scan.sv
rtl/wt_eq.sv
rtl/wt_rule_group.sv
rtl/wt_rule_fire.sv
rtl/wt_rule.sv
rtl/wt_ord_map.sv
rtl/wt_ord_lowest.sv
rtl/wt_ord_intake.sv
rtl/wt_ord_expand.sv
rtl/wt_ord_queue.sv
rtl/wt_ord_start.sv
rtl/wt_ord_beats.sv
rtl/wt_ord_stream.sv
rtl/wt_ord_unret.sv
rtl/wt_ord.sv
rtl/wt_cdc_fifo.sv
rtl/wt_cdc_handshake.sv
rtl/wt_csr_loader.sv
rtl/wt_csr_events.sv
rtl/wt_csr_host.sv
rtl/wt_csr_line.sv
rtl/wt_csr_capture_lane.sv
rtl/wt_csr_capture_host.sv
rtl/wt_csr_capture.sv
rtl/wt_csr_reset.sv
rtl/wt_csr.sv
rtl/wt_dma_ring.sv
rtl/wt_dma_fifo.sv
rtl/wt_dma_hold.sv
rtl/wt_dma_narrow.sv
rtl/wt_dma_gather.sv
rtl/wt_dma_irq.sv
rtl/wt_dma_h2c.sv
rtl/wt_dma_c2h_fill.sv
rtl/wt_dma_c2h.sv
rtl/wt_dma_msix.sv
rtl/wt_dma_regs.sv
rtl/wt_dma_eng_tags.sv
rtl/wt_dma_eng_cpl.sv
rtl/wt_dma_eng_drain.sv
rtl/wt_dma_eng_req.sv
rtl/wt_dma_engine.sv
rtl/wt_dma.sv
rtl/wt_top.sv
