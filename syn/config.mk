# Layout of one unit on ASAP7 by the stock flow. The Makefile's pnr target sets DESIGN_NAME to
# the unit and WT_PNR_DIR to the unit's own build folder, which holds its synthesized netlist.
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export WORK_HOME = $(WT_PNR_DIR)

WT_SYN_DIR := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))
WT_PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7

# NETLIST AND CONSTRAINTS
# The whole design keeps the constraints of its own synthesis, whose netlist has no unit folder.
WT_WHOLE = $(filter wt_top,$(DESIGN_NAME))
export SYNTH_NETLIST_FILES = $(WT_PNR_DIR)/synth/$(if $(WT_WHOLE),,$(DESIGN_NAME)/)$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(WT_SYN_DIR)/$(if $(WT_WHOLE),wt_top.sdc,wt_pnr.sdc)

# RAM MACROS
WT_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeregfile_32x46 fakeregfile_64x64 \
  fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(WT_MACROS),$(WT_PLATFORM_DIR)/lef/$(m).lef) $(WT_EXTRA_LEFS)
export ADDITIONAL_LIBS = $(foreach m,$(WT_MACROS),$(WT_PLATFORM_DIR)/lib/NLDM/$(m).lib)
export ADDITIONAL_GDS = $(WT_EXTRA_GDS)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macros have one Liberty view, which both corners read. The stages load the slow corner's
# libraries, and pnr_modes.tcl then times each corner in a mode of its own.
export CORNER = WC
export WT_CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(WT_EXTRA_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(WT_EXTRA_BC_LIBS)
WT_TIMED_STEPS = FLOORPLAN MACRO_PLACE TAPCELL PDN GLOBAL_PLACE_SKIP_IO IO_PLACEMENT GLOBAL_PLACE \
  RESIZE DETAIL_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE FILLCELL DENSITY_FILL FINAL_REPORT
$(foreach step,$(WT_TIMED_STEPS),$(eval export PRE_$(step)_TCL = $(WT_SYN_DIR)/pnr_modes.tcl))

# FLOORPLAN AND PLACEMENT
# Units full of macros get a lower utilization so that the standard cells between the macro
# columns can still be placed and routed.
WT_UTILIZATION = 50
WT_UTILIZATION_wt_scan_slice = 30
WT_UTILIZATION_wt_ord = 40
WT_UTILIZATION_wt_top = 40
WT_DENSITY = 0.60
# The order unit's outputs leave registers whose hold repair needs room beside them, so the unit
# is placed less densely.
WT_DENSITY_wt_ord = 0.50

WT_UTILIZATION_wt_csr = 40
WT_UTILIZATION_wt_dma = 40
# The rule fire module has 5,175 ports, which on M4 and M5 alone need a die perimeter of about
# 500 um. At 10 % utilization the clock tree of that die spread by some 100 ps, and hold repair
# reached its buffer limit on the inputs that go straight to registers. Its ports also take M6
# and M7, which halves the perimeter they need.
WT_UTILIZATION_wt_rule_fire = 30
WT_PIN_LAYERS_wt_rule_fire = 1
# The scan array's feed has 4,830 port bits and 6,200 cells, so its die is set by its pins. At
# 15 % the pin placer found 4,656 places on four layers, so the die is sized for some 10 % more.
WT_UTILIZATION_wt_scan_feed = 12
WT_PIN_LAYERS_wt_scan_feed = 1
export IO_PLACER_H = M4 $(if $(WT_PIN_LAYERS_$(DESIGN_NAME)),M6)
export IO_PLACER_V = M5 $(if $(WT_PIN_LAYERS_$(DESIGN_NAME)),M7)
export CORE_UTILIZATION = $(or $(WT_UTILIZATION_$(DESIGN_NAME)),$(WT_UTILIZATION))
export PLACE_DENSITY = $(or $(WT_DENSITY_$(DESIGN_NAME)),$(WT_DENSITY))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
# MACRO PINS
# The M4 spacing faults at the macros came from the register-file macro fakeregfile_128x64. Its
# LEF leaves the first 100 nm of M4 at the pin edge without obstruction, and its VDD and VSS
# stripes, 96 nm wide, begin 24 nm behind its 24 nm pins, where the wide-metal rule of M4 asks
# 72 nm. The router dropped vias from M5 onto those pins, and the M4 enclosure of the via (46 nm)
# and its area patch reach past the pin toward the stripes, or run between pin and stripe. The
# faults of wt_csr and wt_scan_slice all lay at these macros and none at their fakeram7_256x32
# and fakeregfile_32x46, whose obstruction covers the pins or whose stripes keep 72 nm.
# pnr_macros.tcl blocks V4 over every macro pin after the power grid, so a pin is entered by a
# straight M4 wire, as on the macros whose obstruction covers their pins. The halos of 10 um
# stay from the attempts before the cause was known.
WT_HALO_wt_csr = 10 10
WT_HALO_wt_dma = 10 10
WT_HALO_wt_scan_slice = 10 10
WT_HALO_wt_ord = 10 10
export MACRO_PLACE_HALO = $(or $(WT_HALO_$(DESIGN_NAME)),2 2)
export POST_PDN_TCL = $(WT_SYN_DIR)/pnr_macros.tcl

# The million cells of the rule unit ran out of memory in timing-driven global placement (11.3 GB
# at its second repair) on a machine shared by other jobs, so they and the whole design are placed
# without the timing and routability loops.
ifneq ($(filter wt_rule wt_top,$(DESIGN_NAME)),)
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
endif

# TIMING REPAIR
# Hold is repaired at both corners with a margin of 10 ps, against the spread between the
# estimates of the repair and the extraction after route. Two inputs of the register unit into its
# line event queue missed hold at BC by 0.3 ps after extraction with that margin, so the unit is
# repaired with 15 ps. An input of the order unit that goes straight to a RAM macro's read address
# missed hold at BC by 2.3 ps after extraction with 10 ps, a spread of 12.3 ps, so that unit is
# repaired with 25 ps.
WT_HOLD_MARGIN_wt_csr = 15
WT_HOLD_MARGIN_wt_ord = 25
export HOLD_SLACK_MARGIN = $(or $(WT_HOLD_MARGIN_$(DESIGN_NAME)),10)
export TNS_END_PERCENT = 100
# Hold repair at the clock tree stage adds at most 20 % of the cells as buffers. Under the hold
# uncertainty most paths from input ports need padding, and more where they reach a macro, which
# asks 50 ps of hold, so on small units that share runs out (the time unit reached its cap of 282
# buffers with 146 ends still short). Hold is therefore repaired again after the clock tree with
# up to 60 % of the cells.
WT_HOLD_BUFFERS = 60
export WT_HOLD_BUFFER_PERCENT = $(or $(WT_HOLD_BUFFERS_$(DESIGN_NAME)),$(WT_HOLD_BUFFERS))
export POST_CTS_TCL = $(WT_SYN_DIR)/pnr_hold.tcl

# REPORTS
# The per-corner timing table of the report script is written after the final report.
export POST_FINAL_REPORT_TCL = $(WT_SYN_DIR)/pnr_corners.tcl
