# Layout of vg_top, or of one unit, at the layout size for the stock ASAP7 flow
export PLATFORM = asap7
export DESIGN_NAME ?= vg_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# The synthesized netlist comes in through SYNTH_NETLIST_FILES, so the sources are listed
# only for the flow's bookkeeping.
export VERILOG_FILES = $(PNR_ROOT)/rtl/$(DESIGN_NAME).sv
export SDC_FILE = $(PNR_ROOT)/syn/vg_top.sdc

# Register-file macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55

# The internal reset reaches every register before placement buffers it, so its recovery
# checks fail by far at the floorplan and its timing repair would work on them alone. We
# skip that repair and let placement rebuild the buffer trees.
export REMOVE_ABC_BUFFERS = 1

# Repair every failing endpoint rather than the flow's default share
export TNS_END_PERCENT = 100

# Hold repair past the flow's buffer limit after the clock tree
export POST_CTS_TCL = $(PNR_ROOT)/pnr/hold_repair.tcl

# Per-corner slack report after the final timing
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/final_report.tcl

# Detailed routing took up to 4 ps of hold slack from the wheel's ends that the repair after
# the global route had left at zero. The wheel and the pacer therefore keep 10 ps in hand in
# both hold repairs.
ifneq ($(filter $(DESIGN_NAME),vg_twheel vg_pacer),)
export HOLD_SLACK_MARGIN = 10
endif

# The register-file macro has all its 212 pins on M4 along one long edge. With a 2 um halo, 78
# of the pacer's 136 macros had only 2.1 um to the next macro on that edge, and detailed
# routing stalled at about 11,000 violations, nearly all at those edges. We widen the channels.
ifeq ($(DESIGN_NAME),vg_pacer)
export MACRO_PLACE_HALO = 5 5
endif
