# Coverage build of the scan-core harness, read after dv/scan/Makefile with COV_DATA and
# COV_STAMP set by the top Makefile
COVERAGE_DIR := $(ROOT)/dv/coverage
VERILATOR_FLAGS += --coverage-line +define+WT_COVERAGE_TOP=tb_scan
TB_SRCS += $(COVERAGE_DIR)/wt_coverage_hook.sv
COV_RUN = +verilator+coverage+file+$(COV_DATA)/scan_$(1).dat

$(BUILD)/small/Vtb_scan $(BUILD)/full/Vtb_scan: $(COVERAGE_DIR)/wt_coverage_hook.sv $(COVERAGE_DIR)/scan.mk $(COV_STAMP)
