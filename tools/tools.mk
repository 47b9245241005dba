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

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CHECK = $(GATESYN) lint --rules chip --no-latches
