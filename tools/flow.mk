# Commands of the team's simulator, synthesis, layout and equivalence tools.
# The project Makefile includes this file and uses only the variables below.

# SIMULATION
# The test runner fills in {flist}, {top}, {seed} and {plusargs}.
SIM_NAME      := poppy
SIM_CMD       := poppy sim --timescale 1ns/1ps -f {flist} --top {top} --seed {seed} {plusargs}
SIM_RANDOM_CMD := poppy sim --timescale 1ns/1ps -f {flist} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module tba_top {plusargs}

# SYNTHESIS LINT (elab)
SYN_LINT      := gatesyn lint --rules chip --no-latches --check-all

# SYNTHESIS
SYN           := gatesyn
SYN_FLAGS     := --same-polarity --threads $(NPROC)
SYN_VERSION   := gatesyn --version
SIM_VERSION   := poppy --version

# LAYOUT AND EQUIVALENCE
PNR_EXE       := laypnr
EQ            := eqcheck

# Synthesis of the whole design at the slow corner. The caller sets SYN_LIBS
# (cell libraries first, macros last, since the first sets the time unit),
# SYN_SDC, SYN_TOP, SYN_LIST and SYN_OUT.
SYN_RUN = $(SYN) --top $(SYN_TOP) $(addprefix --lib ,$(SYN_LIBS)) --sdc $(SYN_SDC) \
          $(SYN_FLAGS) --stat $(SYN_OUT)/cells.txt -o $(SYN_OUT)/$(SYN_TOP).v -f $(SYN_LIST)

# Lines of the synthesis log worth showing: the cell count and timing
# estimate, a relaxed clock, and errors.
SYN_SUMMARY = grep -E "FLOW-040|FLOW-042|Error" $(SYN_OUT)/synth.log || true
