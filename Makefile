include tools/tools.mk

BUILD_DIR ?= build
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
RUMUR ?= rumur
CC := cc
MODEL_CFLAGS := -O2 -mcx16
MODEL_TIME_LIMIT := 300

RTL_PKGS := $(sort $(wildcard rtl/*_pkg.sv))
RTL_MODULES := $(filter-out $(RTL_PKGS),$(sort $(wildcard rtl/*.sv)))
MACRO_MODELS := $(sort $(wildcard rtl/macro/*.sv))
MACRO_DEFINE := +define+CRN_RAM_MACRO
LINT_WAIVERS := rtl/lint_waivers.vlt
MODELS := $(sort $(wildcard model/*.m))

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --quiet $(LINT_WAIVERS)
SLANG_LINT := $(SLANG) -q -Werror

# the whole design once it has a top, else every module on its own
ifneq ($(wildcard rtl/crn_switch.sv),)
TOPS := crn_switch
SIM_SOURCES := -f rtl/crn_switch.f
SYN_SOURCES := -f rtl/crn_switch_syn.f
else
TOPS := $(basename $(notdir $(RTL_MODULES)))
SIM_SOURCES := $(RTL_PKGS) $(RTL_MODULES)
SYN_SOURCES := $(MACRO_DEFINE) $(RTL_PKGS) $(RTL_MODULES)
endif

.PHONY: all lint elab test coverage formal mutants synth model check-tools clean

all: lint elab test

lint:
	@status=0; \
	for top in $(TOPS); do \
	  for build in sim syn; do \
	    if [ $$build = sim ]; then sources="$(SIM_SOURCES)"; else sources="$(SYN_SOURCES)"; fi; \
	    echo "lint $$top, $$build build"; \
	    $(VERILATOR_LINT) $$sources $(addprefix -v ,$(MACRO_MODELS)) --top-module $$top || status=1; \
	    $(SLANG_LINT) $$sources $(addprefix -v ,$(MACRO_MODELS)) --top $$top || status=1; \
	  done; \
	done; \
	if [ $$status != 0 ]; then echo "lint: FAILED"; else echo "lint: clean"; fi; \
	exit $$status

elab:
	@status=0; \
	for top in $(TOPS); do \
	  echo "elab $$top"; \
	  $(ELAB) --top $$top $(addprefix --macro ,$(MACRO_MODELS)) $(SYN_SOURCES) || status=1; \
	done; \
	if [ $$status != 0 ]; then echo "elab: FAILED"; else echo "elab: clean"; fi; \
	exit $$status

test:
	@SIM="$(SIM)" BUILD_DIR="$(BUILD_DIR)" JOBS="$(JOBS)" dv/run_tests.sh

coverage:
	@BUILD_DIR="$(BUILD_DIR)" JOBS="$(JOBS)" VERILATOR="$(VERILATOR)" dv/coverage/run.sh

formal:
	@formal/run.sh $(BUILD_DIR)

mutants:
	@SIM="$(SIM)" BUILD_DIR="$(BUILD_DIR)" JOBS="$(JOBS)" dv/mutants/run.sh

# one unit at the slow corner, macros' libraries last
UNIT ?= crn_switch
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SYN_CELL_LIBS := $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS := $(patsubst rtl/macro/%.sv,$(SYN_LIB_DIR)/%.lib,$(MACRO_MODELS))
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_SDC ?= $(firstword $(wildcard syn/$(UNIT).sdc) syn/crn_switch.sdc)
SYN_OUT ?= $(BUILD_DIR)/synth/$(UNIT)-$(basename $(notdir $(SYN_SDC)))

synth:
	@$(SYNTH) --top $(UNIT) --sdc $(SYN_SDC) --out $(SYN_OUT) \
	  $(addprefix --lib ,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)) \
	  $(foreach pattern,$(SYN_DONT_USE),--dont-use '$(pattern)') \
	  $(SYN_SOURCES)

model:
	@test -n "$(MODELS)" || { echo "model: no model in model/"; exit 1; }
	@mkdir -p $(BUILD_DIR)/model; \
	status=0; \
	for source in $(MODELS); do \
	  name=$$(basename $$source .m); \
	  out=$(BUILD_DIR)/model/$$name; \
	  if ! $(RUMUR) --output $$out.c $$source || ! $(CC) $(MODEL_CFLAGS) -o $$out $$out.c -lpthread; then \
	    echo "FAIL  $$name (does not build)"; status=1; continue; \
	  fi; \
	  rc=0; timeout $(MODEL_TIME_LIMIT) $$out > $$out.log 2>&1 || rc=$$?; \
	  if [ $$rc = 0 ] && grep -q "No error found" $$out.log; then \
	    echo "PASS  $$name ($$(grep -m1 'states,' $$out.log | sed 's/^[[:space:]]*//'))"; \
	  elif [ $$rc = 124 ]; then \
	    echo "FAIL  $$name (ran past $(MODEL_TIME_LIMIT) s)"; status=1; \
	  else \
	    echo "FAIL  $$name (exit $$rc, see $$out.log)"; status=1; \
	  fi; \
	done; \
	exit $$status

check-tools:
	@status=0; \
	for tool in $(SIM_EXE) $(SYN_EXE) $(VERILATOR) verilator_coverage $(SLANG) eqy yosys sby python3 perl; do \
	  command -v $$tool > /dev/null || { echo "check-tools: $$tool is not on PATH"; status=1; }; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
