# verdigris-cc build targets; tool commands live in tools/tools.mk
include tools/tools.mk

PYTHON ?= /usr/bin/python3
BUILDS := rtl/vg_top.f rtl/vg_top_asap7_sim.f
ELAB_BUILDS := rtl/vg_top.f rtl/vg_top_asap7.f
SV_SOURCES := $(shell find rtl dv -name '*.sv' -not -path '*/build/*')

.PHONY: all lint lint-verilator lint-slang lint-format test elab mutants coverage check-tools clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for f in $(BUILDS); do echo "lint $$f"; $(VERILATOR_LINT) -f $$f || exit 1; done

lint-slang:
	@for f in $(BUILDS); do echo "slang $$f"; $(SLANG) --top vg_top -f $$f -q || exit 1; done

lint-format:
	@$(VERIBLE_FORMAT) --verify --inplace $(SV_SOURCES) > build_format.log 2>&1; rc=$$?; \
	  cat build_format.log; rm -f build_format.log; \
	  if [ $$rc -ne 0 ]; then echo "format check failed: run make format"; exit 1; fi

format:
	$(VERIBLE_FORMAT) --inplace $(SV_SOURCES)

test:
	$(PYTHON) dv/run_tests.py $(CHECKS)

elab:
	@mkdir -p build/elab
	@for f in $(ELAB_BUILDS); do echo "elab $$f"; \
	  $(ELAB_CHECK) --top vg_top -f $$f > build/elab/$$(basename $$f .f).log 2>&1 || \
	  { cat build/elab/$$(basename $$f .f).log; exit 1; }; done

# Line and branch coverage of rtl/ and the cover points of dv/cover over the whole suite, in
# the simulator that counts them; fails below 90% or on a file, test or cover point with no data
COVERAGE_DIR ?= build/coverage
coverage:
	@$(PYTHON) dv/run_tests.py --sim verilator --cov --build $(COVERAGE_DIR) -j $(JOBS); \
	  tests_rc=$$?; \
	  $(PYTHON) dv/coverage.py --build $(COVERAGE_DIR) --tool "$(VERILATOR_COVERAGE)" || exit 1; \
	  exit $$tests_rc

# Proofs at the proof size, with their covers; each bounded proof states its depth
FORMAL_JOBS ?= 2
# Seconds per proof, counted from when it holds a core slot. The longest, the calendar proof,
# takes about 1,020 s of solver time.
FORMAL_TIMEOUT ?= 3600
.PHONY: formal
formal:
	$(PYTHON) dv/formal/run_formal.py -j $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

# One-line faults planted in copies of the tree, each run against the tests in its table row.
# Each row runs its tests two at a time.
MUTANT_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS)

# Every tool that the build and CI use must be on the path
check-tools:
	@for tool in $(REQUIRED_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done

clean:
	rm -rf build

# Synthesis and timing of every unit and the full top, outside CI; results in build/synth
.PHONY: synth
synth: $(SYNTH_SUMMARIES)
	@$(PYTHON) syn/synth_table.py $(SYNTH_DIR) $(SYNTH_TOPS)

# Layout at the layout size, unit by unit, outside CI; results in build/pnr. For each unit:
# synthesis, the router under the stock flow and the equivalence check of the routed netlist.
# For the top: synthesis, one top-level test on its netlist and the netlist leaving reset from
# unknown state. The table at the end fails the run on any miss. make -jN pnr lays out N units
# at once; PNR_TOP=vg_<unit> with the pnr-* step targets runs one unit alone.
PNR_DIR ?= build/pnr
PNR_FILELIST ?= rtl/vg_top_layout.f
PNR_UNITS ?= $(SYNTH_UNITS)
PNR_TOP ?= vg_top
PNR_SYNTH = $(PNR_DIR)/synth/$(PNR_TOP)
PNR_TOP_SYNTH = $(PNR_DIR)/synth/vg_top
PNR_WORK = $(abspath $(PNR_DIR))/flow/$(PNR_TOP)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_TOP)/base
PNR_ROUTED = $(PNR_RESULTS)/6_final.v
PNR_EQUIV_DIR = $(PNR_DIR)/equiv/$(PNR_TOP)
# Units whose equivalence may let an unknown of the reference match any value, each with its
# reason; a unit not listed has no allowance
PNR_EQUIV_ALLOW ?= pnr/equiv_allow.txt
PNR_TEST ?= +test=cnp_port
PNR_TEST_SEED ?= 19

.PHONY: pnr pnr-synth pnr-layout pnr-equiv pnr-gate pnr-reset pnr-top

pnr: $(PNR_UNITS:%=pnr-unit-%) pnr-top
	$(PYTHON) pnr/pnr_table.py $(PNR_DIR) $(PNR_UNITS)

# A failed step ends that unit's run; the table reports it. The steps go one after the other,
# because the layout needs the netlist that the synthesis step writes.
pnr-unit-%:
	@rm -f $(PNR_DIR)/equiv/$*/status.txt
	-$(MAKE) PNR_TOP=$* pnr-synth && $(MAKE) PNR_TOP=$* pnr-layout && \
	  $(MAKE) PNR_TOP=$* pnr-equiv

pnr-top:
	@rm -f $(PNR_DIR)/gate/status.txt $(PNR_DIR)/reset/status.txt
	-$(MAKE) PNR_TOP=vg_top pnr-synth
	-$(MAKE) pnr-gate
	-$(MAKE) pnr-reset

pnr-synth:
	$(MAKE) SYNTH_FILELIST=$(PNR_FILELIST) SYNTH_DIR=$(PNR_DIR)/synth SYNTH_STAGES=1 \
	  $(PNR_SYNTH)/summary.txt
	@grep -q '^status synthesized' $(PNR_SYNTH)/summary.txt || \
	  { cat $(PNR_SYNTH)/summary.txt; exit 1; }

pnr-layout: $(PNR_ROUTED)

# The netlist goes in as the flow's synthesis result. The -o options keep the flow from
# rebuilding it from the sources. The flow's own make runs its stages one at a time (-j1),
# because its stage rules are not written for parallel make.
$(PNR_ROUTED): $(PNR_SYNTH)/netlist.v $(SYNTH_SDC) pnr/config.mk pnr/final_report.tcl \
  pnr/hold_repair.tcl pnr/macro_columns.tcl pnr/macro_snap.tcl pnr/reroute.tcl
	@rm -rf $(PNR_WORK)
	@mkdir -p $(PNR_RESULTS)
	@cp -p $(PNR_SYNTH)/netlist.v $(PNR_RESULTS)/1_2_yosys.v
	@cp -p $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "layout $(PNR_TOP), log in $(PNR_WORK)/flow.log"
	@cd $(PNR_WORK) && $(PNR_FLOW) -j1 DESIGN_CONFIG=$(CURDIR)/pnr/config.mk PNR_ROOT=$(CURDIR) \
	  DESIGN_NAME=$(PNR_TOP) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_SYNTH)/netlist.v) \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish \
	  > $(PNR_WORK)/flow.log 2>&1 || { tail -30 $(PNR_WORK)/flow.log; exit 1; }

pnr-equiv:
	@echo "equivalence of the routed netlist of $(PNR_TOP)"
	@mkdir -p $(PNR_EQUIV_DIR)
	@$(PNR_EQUIV) $(PNR_EQUIV_DIR)/run $(PNR_ROUTED) $(PNR_SYNTH)/stages $(PNR_FILELIST) \
	  $(PNR_TOP); \
	  echo "exit $$?" > $(PNR_EQUIV_DIR)/status.txt
	@grep -qx 'exit 0' $(PNR_EQUIV_DIR)/status.txt

# The netlist's top is renamed so that a stand-in vg_top with the RTL's parameters wraps it.
# Both gate-level runs take this one renamed copy.
PNR_GATE_NETLIST = $(abspath $(PNR_DIR))/gate_netlist/netlist.v

$(PNR_GATE_NETLIST): $(PNR_TOP_SYNTH)/netlist.v
	@mkdir -p $(@D)
	@sed 's/^module vg_top\([ (]\)/module vg_top_netlist\1/' $< > $@

pnr-gate: $(PNR_GATE_NETLIST)
	@echo "top-level test $(PNR_TEST) on the synthesized netlist"
	@mkdir -p $(PNR_DIR)/gate
	@cd $(PNR_DIR)/gate && $(GATE_SIM) -F $(CURDIR)/dv/gate/gate.f $(GATE_CELLS) \
	  $(PNR_GATE_NETLIST) \
	  $(CURDIR)/dv/tb/vg_tb_if.sv $(CURDIR)/dv/tb/vg_tb_pkg.sv $(CURDIR)/dv/tb/tb_top.sv \
	  --top tb_top --seed $(PNR_TEST_SEED) $(PNR_TEST) +seed=$(PNR_TEST_SEED) +wd=. \
	  > test.log 2>&1; echo "exit $$?" > status.txt
	@$(PYTHON) pnr/pnr_table.py --sim $(PNR_DIR)/gate

pnr-reset: $(PNR_GATE_NETLIST)
	@echo "synthesized netlist from unknown state through reset"
	@mkdir -p $(PNR_DIR)/reset
	@cd $(PNR_DIR)/reset && $(GATE_SIM) -F $(CURDIR)/dv/gate/gate.f $(GATE_CELLS) \
	  $(PNR_GATE_NETLIST) \
	  $(CURDIR)/dv/gate/tb_gate_reset.sv --top tb_gate_reset --seed 1 \
	  > test.log 2>&1; echo "exit $$?" > status.txt
	@$(PYTHON) pnr/pnr_table.py --sim $(PNR_DIR)/reset
