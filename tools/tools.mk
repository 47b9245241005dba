# Tool commands, included by the Makefile
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
GATESYN ?= gatesyn
POPPY ?= poppy
JOBS ?= $(shell nproc)

# Lint waivers, each with its reason, are in tools/verilator_waivers.vlt
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall --top-module vg_top tools/verilator_waivers.vlt

# Simulation build: assertions on, unknowns randomized so tests start from random state
VERILATOR_SIM = $(VERILATOR) --binary --timing --assert -O2 --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN --error-limit 50 -j $(JOBS)
VERILATOR_COV = --coverage-line --coverage-user
VERILATOR_COVERAGE ?= verilator_coverage

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CHECK = $(GATESYN) lint --rules chip --no-latches --ours rtl/macro/fakeregfile_128x64.sv

# Synthesis at the ASAP7 slow corner, each unit and the whole top, results in build/synth.
# Hold is timed at the fast corner by the router's timer on each netlist.
LAYPNR ?= laypnr
FLOW_HOME ?= /opt/orfs/flow
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_DIR ?= build/synth
SYNTH_FILELIST ?= rtl/vg_top_asap7.f
SYNTH_SDC ?= syn/vg_top.sdc
SYNTH_UNITS ?= vg_csr vg_ctx vg_evpipe vg_rpalu vg_recip vg_twheel vg_txacct vg_np vg_pacer \
  vg_txarb vg_stats
SYNTH_TOPS ?= $(SYNTH_UNITS) vg_top
SYNTH_THREADS ?= 4
SYNTH_INPUTS = $(wildcard rtl/*.sv rtl/*.svh rtl/*.f) $(SYNTH_FILELIST) $(SYNTH_SDC) \
  syn/hold_check.tcl tools/synth.tcl tools/tools.mk
SYNTH_SUMMARIES = $(SYNTH_TOPS:%=$(SYNTH_DIR)/%/summary.txt)
SYNTH_ENV = TMPDIR=/tmp PLATFORM_DIR=$(SYNTH_PLATFORM) SYNTH_THREADS=$(SYNTH_THREADS) \
  SYNTH_STAGES=$(SYNTH_STAGES)

# A top that fails to synthesize still gets a summary, with the first error, so the table
# shows it and make does not retry it until a source changes. The summary takes the time at
# which the run started, so a source edited during the run makes the next call run it again.
$(SYNTH_DIR)/%/summary.txt: $(SYNTH_INPUTS)
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/netlist.v $(@D)/hold_summary.txt
	@touch $(@D)/start.stamp
	@echo "synth $*"
	@$(SYNTH_ENV) $(GATESYN) tools/synth.tcl $* $(@D) $(SYNTH_FILELIST) $(SYNTH_SDC) \
	  > $(@D)/synth.log 2>&1 || \
	  { echo "status failed"; grep -m1 '^ERROR' $(@D)/synth.log | sed 's/^/error /'; } > $@
	@if grep -q 'FLOW-042' $(@D)/synth.log; then echo "clock_missed yes" >> $@; fi
	@if [ -f $(@D)/netlist.v ]; then \
	  $(SYNTH_ENV) SYNTH_OUT=$(@D) SYNTH_TOP=$* SYNTH_SDC=$(SYNTH_SDC) \
	    $(LAYPNR) -exit syn/hold_check.tcl > $(@D)/hold.log 2>&1 || \
	    echo "hold_status failed" > $(@D)/hold_summary.txt; \
	fi
	@touch -r $(@D)/start.stamp $@

# Tools the build and CI need on the path
REQUIRED_TOOLS = verilator verilator_coverage slang verible-verilog-format gatesyn poppy sby yosys \
  make g++

# Layout: the stock flow with laypnr as its OpenROAD, eqcheck on the routed netlist, and Poppy
# on the synthesized netlist with the platform's cell models, timing checks off
EQCHECK ?= eqcheck
PNR_CORES ?= 4
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES)
PNR_EQUIV = PLATFORM_DIR=$(SYNTH_PLATFORM) EQUIV_THREADS=$(SYNTH_THREADS) \
  EQUIV_ALLOW=$(PNR_EQUIV_ALLOW) tools/pnr_equiv.sh
GATE_CELLS = $(wildcard $(SYNTH_PLATFORM)/verilog/stdcell/*RVT*.v) \
  $(SYNTH_PLATFORM)/verilog/stdcell/empty.v
GATE_SIM = $(POPPY) sim -nospecify --threads 2
