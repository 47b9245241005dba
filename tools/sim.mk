# Builds one simulation binary: make -f tools/sim.mk TOP=tb FILELIST=list OUT=dir [DEFINES=...] [COV=1]
SIM_TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(SIM_TOOLS_DIR)tools.mk

ifeq ($(COV),1)
COV_FLAGS = $(VERILATOR_COV)
endif

.PHONY: build
build:
	@mkdir -p $(OUT)
	$(VERILATOR_SIM) $(COV_FLAGS) $(addprefix +define+,$(DEFINES)) -Mdir $(OUT) \
	  --top-module $(TOP) -f $(FILELIST) -o V$(TOP) > $(OUT)/build.log 2>&1 || \
	  (tail -40 $(OUT)/build.log; exit 1)

# Compiles and runs one test in one step (the team's simulator): make -f tools/sim.mk run-onestep
# TOP=tb FILELIST=list SEED=n ARGS="+plusargs"
.PHONY: run-onestep
run-onestep:
	$(SIM_TOOLS_DIR)poppy_once_more.sh $(POPPY) sim -f $(FILELIST) $(addprefix +define+,$(DEFINES)) --top $(TOP) --seed $(SEED) \
	  $(if $(RANDOM_INIT),--two-state=random:$(SEED) --two-state-module $(RANDOM_INIT)) $(ARGS)
