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
# a port bound to a net of another width is an error
SLANG_LINT := $(SLANG) -q -Werror -Wport-width-expand -Wport-width-trunc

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

# lint also runs every other configuration of the switch, each from a top of its own in
# dv/lint, with that top's own waivers beside it
LINT_TOP_DIR := dv/lint
LINT_TOPS := $(TOPS) $(basename $(notdir $(wildcard $(LINT_TOP_DIR)/*.sv)))

.PHONY: all lint elab test coverage formal mutants synth pnr pnr-join gate model check-tools clean

all: lint elab test

lint:
	@status=0; \
	for top in $(LINT_TOPS); do \
	  top_source=""; top_waivers=""; \
	  if [ -f $(LINT_TOP_DIR)/$$top.sv ]; then top_source=$(LINT_TOP_DIR)/$$top.sv; fi; \
	  if [ -f $(LINT_TOP_DIR)/$$top.vlt ]; then top_waivers=$(LINT_TOP_DIR)/$$top.vlt; fi; \
	  for build in sim syn; do \
	    if [ $$build = sim ]; then sources="$(SIM_SOURCES)"; else sources="$(SYN_SOURCES)"; fi; \
	    echo "lint $$top, $$build build"; \
	    $(VERILATOR_LINT) $$top_waivers $$sources $(addprefix -v ,$(MACRO_MODELS)) $$top_source \
	      --top-module $$top || status=1; \
	    $(SLANG_LINT) $$sources $(addprefix -v ,$(MACRO_MODELS)) $$top_source \
	      --top $$top || status=1; \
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
SYN_FLAGS ?=
SYN_OUT ?= $(BUILD_DIR)/synth/$(UNIT)-$(basename $(notdir $(SYN_SDC)))

synth:
	@$(SYNTH) $(SYN_FLAGS) --top $(UNIT) --sdc $(SYN_SDC) --out $(SYN_OUT) \
	  $(addprefix --lib ,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)) \
	  $(foreach pattern,$(SYN_DONT_USE),--dont-use '$(pattern)') \
	  $(SYN_SOURCES)

# layout of each unit that the switch instantiates, outside CI
PNR_UNITS := crn_acq_in crn_circuit crn_xbar crn_mem_br crn_req_br crn_tracker crn_ctl_net crn_order \
  crn_regs crn_stats crn_contain
ifeq ($(origin UNIT),command line)
PNR_RUN := $(UNIT)
else
PNR_RUN := $(PNR_UNITS)
endif
PNR_DIR := $(BUILD_DIR)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC := syn/crn_switch.sdc
PNR_CORES ?= 4

pnr:
	@status=0; \
	for unit in $(PNR_RUN); do \
	  dir=$(PNR_DIR)/$$unit; \
	  echo "pnr $$unit"; \
	  mkdir -p $$dir; \
	  $(SYNTH) --for-check --top $$unit --sdc $(PNR_SDC) --out $$dir/synth \
	    $(addprefix --lib ,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)) \
	    $(foreach pattern,$(SYN_DONT_USE),--dont-use '$(pattern)') \
	    $(SYN_SOURCES) > $$dir/synth.out 2>&1 || { \
	      test -s $$dir/synth/summary.txt || { cat $$dir/synth.out; status=1; continue; }; \
	      echo "pnr $$unit: the synthesis estimate misses the clock, layout goes on"; }; \
	  $(LAYOUT) --unit $$unit --config $(PNR_CONFIG) --netlist $$dir/synth/netlist.v --sdc $(PNR_SDC) \
	    --work $$dir/layout --cores $(PNR_CORES) --report syn/pnr/corners.tcl || { status=1; continue; }; \
	  $(EQUIV) --top $$unit --synth $$dir/synth --out $$dir/equiv --clock clk_i \
	    --netlist $$dir/layout/results/asap7/$$unit/base/6_final.v \
	    $(addprefix --lib ,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)) || status=1; \
	done; \
	syn/pnr/summary.py $(PNR_DIR) $(PNR_RUN) || status=1; \
	$(if $(filter command line,$(origin UNIT)),,$(PNR_JOIN)) \
	exit $$status

# the routed units joined by the switch's netlist and timed at the fast corner, the last step of
# make pnr of every unit
JOIN_DIR := $(PNR_DIR)/crn_switch
JOIN_LIBS := $(subst _SS_,_FF_,$(SYN_CELL_LIBS)) $(SYN_MACRO_LIBS)
PNR_JOIN = $(JOIN) --top crn_switch --units "$(PNR_UNITS)" --pnr $(PNR_DIR) --out $(JOIN_DIR) \
  --sdc $(PNR_SDC) --script syn/pnr/join.tcl $(addprefix --lib ,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)) \
  $(addprefix --timing-lib ,$(JOIN_LIBS)) $(foreach pattern,$(SYN_DONT_USE),--dont-use '$(pattern)') \
  $(SYN_SOURCES) || status=1; \
  syn/pnr/summary.py --join $(JOIN_DIR) || status=1;

pnr-join:
	@status=0; \
	$(PNR_JOIN) \
	exit $$status

# the synthesized switch in the simulator with the platform's cell models, outside CI
GATE_NETLIST ?= $(BUILD_DIR)/synth/crn_switch-crn_switch/netlist.v
GATE_DIR := $(BUILD_DIR)/gate
GATE_CELLS := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*_RVT_*.v)) $(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_TESTS ?= stream_one mc_wrap

gate:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(GATE_DIR); \
	sed 's/^module crn_switch(/module crn_switch_netlist(/' $(GATE_NETLIST) > $(GATE_DIR)/crn_switch_netlist.v; \
	grep -q '^module crn_switch_netlist(' $(GATE_DIR)/crn_switch_netlist.v || { echo "gate: no module crn_switch in $(GATE_NETLIST)"; exit 1; }; \
	status=0; \
	echo "gate reset check"; \
	$(SIM) -f dv/gate/files.f --top tb_gate --seed 1 $(SIM_GATE_FLAGS) \
	  $(addprefix -v ,$(GATE_CELLS) $(MACRO_MODELS)) $(GATE_DIR)/crn_switch_netlist.v || status=1; \
	for test in $(GATE_TESTS); do \
	  echo "gate $$test"; \
	  $(SIM) -f dv/gate/files.f --top tb_top --seed 1 $(SIM_GATE_FLAGS) \
	    $(addprefix -v ,$(GATE_CELLS) $(MACRO_MODELS)) $(GATE_DIR)/crn_switch_netlist.v \
	    +test=$$test +seed=1 || status=1; \
	done; \
	exit $$status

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
	for tool in $(SIM_EXE) $(SYN_EXE) $(VERILATOR) verilator_coverage $(SLANG) eqy yosys sby python3 perl \
	  $(CC) c++; do \
	  command -v $$tool > /dev/null || { echo "check-tools: $$tool is not on PATH"; status=1; }; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
