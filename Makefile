# verdigris-cc build targets; tool commands live in tools/tools.mk
include tools/tools.mk

PYTHON ?= /usr/bin/python3
BUILDS := rtl/vg_top.f rtl/vg_top_asap7_sim.f
ELAB_BUILDS := rtl/vg_top.f rtl/vg_top_asap7.f
SV_SOURCES := $(shell find rtl dv -name '*.sv' -not -path '*/build/*')

.PHONY: all lint lint-verilator lint-slang lint-format test elab mutants check-tools clean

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

# Proofs at the proof size, with their covers; each bounded proof states its depth
FORMAL_JOBS ?= 2
.PHONY: formal
formal:
	$(PYTHON) dv/formal/run_formal.py -j $(FORMAL_JOBS)

# One-line faults planted in copies of the tree, each run against the tests in its table row
mutants:
	$(PYTHON) dv/mutants/run.py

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
