rtl/wt_pkg.sv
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
rtl/wt_arb_seq.sv
rtl/wt_arb.sv
rtl/wt_norm.sv
rtl/wt_disp_d2.sv
rtl/wt_disp_map.sv
rtl/wt_disp_lane.sv
rtl/wt_disp.sv
rtl/wt_scan_engine.sv
rtl/wt_scan_copy.sv
rtl/wt_scan_result.sv
rtl/wt_scan.sv
rtl/wt_eq.sv
rtl/wt_rule.sv
rtl/wt_ord_map.sv
rtl/wt_ord_intake.sv
rtl/wt_ord_expand.sv
rtl/wt_ord_queue.sv
rtl/wt_ord_start.sv
rtl/wt_ord_beats.sv
rtl/wt_ord_stream.sv
rtl/wt_ord.sv
rtl/wt_cdc_fifo.sv
rtl/wt_cdc_handshake.sv
rtl/wt_csr_host.sv
rtl/wt_csr_line.sv
rtl/wt_csr.sv
rtl/wt_top.sv
