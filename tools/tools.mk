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

# synthesis read of the design: $(ELAB) --top TOP [--macro FILE..] [+define+NAME..] SOURCES
ELAB := tools/elab.sh

# router and equivalence checking
PNR := $(PNR_EXE)
EQ := $(EQ_EXE)

# synthesis of one unit: $(SYNTH) --top TOP --sdc FILE --out DIR [--lib FILE..] [--dont-use PATTERN..] SOURCES
SYNTH := tools/synth.sh
