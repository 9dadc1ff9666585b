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
