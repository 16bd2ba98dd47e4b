# team tools
SIM_EXE := poppy
SYN_EXE := gatesyn
PNR_EXE := laypnr
EQ_EXE := eqcheck
export SIM_EXE SYN_EXE PNR_EXE EQ_EXE

# one simulation: $(SIM) -f LIST --top TOP [--seed N] [--random-init MODULE] [+ARG..]
SIM := tools/sim.sh
SIM_FLAGS ?=
export SIM_FLAGS

# a netlist runs on the cell models without their timing
SIM_GATE_FLAGS := -nospecify

# synthesis read of the design: $(ELAB) --top TOP [--macro FILE..] [+define+NAME..] SOURCES
ELAB := tools/elab.sh

# router and equivalence checking
PNR := $(PNR_EXE)
EQ := $(EQ_EXE)

# synthesis of one unit: $(SYNTH) --top TOP --sdc FILE --out DIR [--lib FILE..] [--dont-use PATTERN..] SOURCES
SYNTH := tools/synth.sh

# layout of one unit by the stock flow on the router:
# $(LAYOUT) --unit TOP --config FILE --netlist FILE --sdc FILE --work DIR [--cores N] [--report FILE]
LAYOUT := tools/layout.sh

# equivalence of a routed netlist and its RTL:
# $(EQUIV) --top TOP --synth DIR --netlist FILE --out DIR --clock NAME [--lib FILE..]
EQUIV := tools/equiv.sh

# the routed units joined by the top's netlist and timed:
# $(JOIN) --top TOP --units "UNIT.." --pnr DIR --out DIR --sdc FILE --script FILE [--lib FILE..]
#         [--timing-lib FILE..] [--dont-use PATTERN..] SOURCES
JOIN := tools/join.sh
