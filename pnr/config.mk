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

# vg_txarb (2,293 ports, 3,900 cells) and vg_evpipe (3,526 ports) have more ports than the
# edges of their cores hold at the default pin spacing of two tracks, so their pins take
# every track.
ifneq ($(filter $(DESIGN_NAME),vg_txarb vg_evpipe),)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The macro placer left pin edges of the register-file macros a few um from each other or
# from another macro, where the router could not reach every pin. In these units we place
# the macros in columns ourselves, each with a wide channel on its pin side. vg_ctx has 12
# macros and few cells, so it needs a larger core for those channels, and its route closes
# only in a second call of the router. vg_twheel, grown by its 18-bit deadlines, left 467
# violations at a macro's pin edge with the placer's own placement.
ifneq ($(filter $(DESIGN_NAME),vg_ctx vg_np vg_txacct vg_twheel),)
  export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/pnr/macro_columns.tcl
endif
ifeq ($(DESIGN_NAME),vg_ctx)
  export CORE_UTILIZATION = 25
  export POST_DETAIL_ROUTE_TCL = $(PNR_ROOT)/pnr/reroute.tcl
endif

# The hold repairs work on estimated wires, and after the detailed route vg_evpipe missed
# hold at BC by 1.4 ps on extracted ones. The small units therefore repair hold to 5 ps, and
# vg_evpipe, which still missed by 1.2 ps at 5 ps, to 9 ps. At 15 ps the second repair ran
# out of buffers on vg_evpipe. vg_txarb missed by 0.7 ps at 5 ps on a register that drives
# cnp_ready_o, and takes 9 ps too.
ifneq ($(filter $(DESIGN_NAME),vg_csr vg_ctx vg_rpalu vg_recip vg_txacct vg_np vg_stats),)
  export HOLD_SLACK_MARGIN = 5
endif
ifneq ($(filter $(DESIGN_NAME),vg_evpipe vg_txarb),)
  export HOLD_SLACK_MARGIN = 9
endif

# Detailed routing took up to 4 ps of hold slack from the wheel's ends that the repair after
# the global route had left at zero. The wheel missed by 1.7 ps at 10 ps after its slot lists
# moved into a module of their own, and the routed pacer by 3.2 ps at BC, so both keep 15 ps
# in hand in both hold repairs.
ifneq ($(filter $(DESIGN_NAME),vg_pacer vg_twheel),)
export HOLD_SLACK_MARGIN = 15
endif

# M8 and M9, which the power grid leaves free, give the router more room to lead the pacer's
# macro pins out, and shorten its clock tree by about 270 ps. The wheel stays at M7, where it
# closes. Routed up to M9 its shorter tree cost the timebase inputs 68 ps of setup.
ifeq ($(DESIGN_NAME),vg_pacer)
  export MAX_ROUTING_LAYER = M9
endif

# The pacer keeps the placer's own macro places with a 10 um halo. With the macro columns its
# global route failed, with 7,606 nets to cross a 45 um strip of the columns on 6,077 tracks.
# With a 5 um halo the router left 517 violations, most of them M4 spacing at the macro pin
# edges, and an unrouted net. The placer leaves the macros off the tracks, so we snap each one
# to put its pins on M4 tracks and between M5 tracks, as in the columns. The router's passes
# are capped to end the run in time.
ifeq ($(DESIGN_NAME),vg_pacer)
  export POST_MACRO_PLACE_TCL = $(PNR_ROOT)/pnr/macro_snap.tcl
  export POST_DETAIL_ROUTE_TCL = $(PNR_ROOT)/pnr/reroute.tcl
  export MACRO_PLACE_HALO = 10 10
  export DETAILED_ROUTE_END_ITERATION = 24
endif
