# Commands of the team's simulator, synthesis, layout and equivalence tools.
# The project Makefile includes this file and uses only the variables below.

# SIMULATION
# The test runner fills in {flist}, {top}, {seed} and {plusargs}.
SIM_NAME      := poppy
# A failing run ends at its 50th error rather than at its watchdog
SIM_ERRORS    := --stop-after-errors 50
SIM_CMD       := poppy sim --timescale 1ns/1ps $(SIM_ERRORS) -f {flist} --top {top} --seed {seed} {plusargs}

# SYNTHESIS LINT (elab)
SYN_LINT      := gatesyn lint --rules chip --no-latches --check-all
# The RAM macros' simulation models are read as the project's own files
syn_lint_models = $(foreach file,$(1),--ours $(file))

# SYNTHESIS
SYN           := gatesyn
SYN_FLAGS     := --same-polarity --threads $(NPROC)

# LAYOUT AND EQUIVALENCE
PNR_EXE       := laypnr

# Synthesis of the whole design at the slow corner. The caller sets SYN_LIBS
# (cell libraries first, macros last, since the first sets the time unit),
# SYN_SDC, SYN_TOP, SYN_LIST and SYN_OUT.
SYN_RUN = $(SYN) --top $(SYN_TOP) $(addprefix --lib ,$(SYN_LIBS)) --sdc $(SYN_SDC) \
          $(SYN_FLAGS) --stat $(SYN_OUT)/cells.txt -o $(SYN_OUT)/$(SYN_TOP).v -f $(SYN_LIST)

# Lines of the synthesis log worth showing: the cell count and timing
# estimate, a relaxed clock, and errors.
SYN_SUMMARY = grep -E "FLOW-040|FLOW-041|FLOW-042|FLOW-046|Error" $(SYN_OUT)/synth.log || true

# The block fails on a missed estimate, on a relaxed clock (FLOW-042), and
# when the note of the estimate (FLOW-040) is missing.
SYN_CHECK = grep -q "FLOW-040.* is met with" $(SYN_OUT)/synth.log \
            || { echo "$(SYN_TOP): timing estimate missed or missing"; exit 1; }; \
            ! grep -q "FLOW-042" $(SYN_OUT)/synth.log \
            || { echo "$(SYN_TOP): synthesis relaxed the clock"; exit 1; }

# IMPLEMENTATION FLOW
# Unit by unit: synthesis at the slow corner, place and route under the
# OpenROAD flow scripts with the layout tool as OPENROAD_EXE, sign-off
# figures, and equivalence of the synthesized and routed netlists. The
# Makefile instantiates the rules with $(eval $(FLOW_RULES)).
FLOW_DIR       = $(BUILD)/flow
FLOW_UNITS    ?= tba_fft tba_grid tba_cfr tba_cpw tba_mix tba_pool tba_sched tba_dma \
                 tba_dma_regs tba_regs tba_timer tba_duc tba_dac
# The receive block's units, read from the receive block's file list
FLOW_RX_UNITS ?= tba_rx_regs tba_rx_timer tba_adc tba_ddc tba_rxwin tba_prach_occ tba_prach \
                 tba_rxsched tba_rxfft tba_rxpack tba_rxdma tba_rx_pool
# The fronthaul build's own units, read from its file list
FLOW_FH_UNITS ?= tba_fh_cdc tba_fh_parse tba_fh_prb tba_fh_sym tba_fh_regs
FLOW_ALL_UNITS = $(FLOW_UNITS) $(FLOW_FH_UNITS) $(FLOW_RX_UNITS)
FLOW_TOPS      = tba_top tba_fh_top tba_rx_top
flow_list      = $(if $(filter $(FLOW_RX_UNITS) tba_rx_top,$(1)),$(RX_RTL_LIST),$(if $(filter $(FLOW_FH_UNITS) tba_fh_top,$(1)),$(FH_RTL_LIST),$(RTL_LIST)))
FLOW_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
FLOW_CELL_LIBS = $(addprefix $(FLOW_LIB_DIR)/,asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)
FLOW_MACROS    = fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram7_128x64 \
                 fakeram7_256x256 fakeram7_64x256
FLOW_LIBS      = $(FLOW_CELL_LIBS) $(foreach m,$(FLOW_MACROS),$(FLOW_LIB_DIR)/$(m).lib)
FLOW_SDC       = syn/tba.sdc
FLOW_CONFIG    = syn/config.mk
FLOW_CORES    ?= $(NPROC)
# A hold repair that reaches the buffer limit of the layout settings stops
# the run with an error in this router unless it is told to warn. With the
# warning the unit is routed and the sign-off check reports its hold.
FLOW_HOLD_FLAGS = -warn_on_max_buffer_count
FLOW_ORFS      = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(abspath $(FLOW_CONFIG)) OPENROAD_EXE=$(shell command -v $(PNR_EXE)) \
                 NUM_CORES=$(FLOW_CORES) TBA_HOLD_REPAIR_FLAGS="$(FLOW_HOLD_FLAGS)"

# Gate-level reset test: the cell models come from the platform, found by
# the file list through TBA_CELL_VERILOG, and the netlist through
# TBA_GATE_NETLIST.
FLOW_GATE_LIST    = dv/gate/gate_reset.f
FLOW_GATE_TOP     = tb_gate_reset
FLOW_GATE_TOP_LIST = dv/gate/gate_top.f
FLOW_GATE_TOP_RUN  = tb_top:smoke
FLOW_GATE_TIMEOUT ?= 14400
FLOW_GATE_SIM_CMD  = poppy sim --timescale 1ns/1ps $(SIM_ERRORS) -nospecify -f $(FLOW_GATE_TOP_LIST) \
                     --top {top} --seed {seed} {plusargs}
FLOW_GATE_NETLIST ?= $(FLOW_DIR)/unit/tba_top/tba_top.v
FLOW_CELL_VERILOG = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

define FLOW_RULES
.PHONY: flow-check-home pnr equiv equiv-synth gatesim gatesim-top \
        pnr-rx equiv-rx pnr-fh equiv-fh \
        $(addprefix synth-,$(FLOW_ALL_UNITS) $(FLOW_TOPS)) $(addprefix pnr-,$(FLOW_ALL_UNITS)) \
        $(addprefix equiv-,$(FLOW_ALL_UNITS)) $(addprefix equiv-synth-,$(FLOW_ALL_UNITS) $(FLOW_TOPS))

flow-check-home:
	@test -n "$$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }

# One unit at the slow corner: netlist, cells, estimate, stages and reference
$(addprefix synth-,$(FLOW_ALL_UNITS) $(FLOW_TOPS)): synth-%: flow-check-home
	@mkdir -p $$(FLOW_DIR)/unit/$$*
	$$(SYN) tools/synth.tcl $$* $$(call flow_list,$$*) $$(FLOW_SDC) $$(FLOW_DIR)/unit/$$* $$(NPROC) $$(FLOW_LIBS) \
	    > $$(FLOW_DIR)/unit/$$*/synth.log 2>&1 || { tail -n 20 $$(FLOW_DIR)/unit/$$*/synth.log; exit 1; }
	@grep -E "FLOW-040|FLOW-042" $$(FLOW_DIR)/unit/$$*/synth.log | sed 's/^/$$*: /'; true

# Place and route from the unit's netlist, then its sign-off figures
$(addprefix pnr-,$(FLOW_ALL_UNITS)): pnr-%: synth-%
	rm -rf $$(FLOW_DIR)/pnr/$$*
	@mkdir -p $$(FLOW_DIR)/pnr/$$*
	cd $$(FLOW_DIR)/pnr/$$* && $$(FLOW_ORFS) TBA_UNIT=$$* \
	    TBA_NETLIST=$$(abspath $$(FLOW_DIR)/unit/$$*/$$*.v) > make.log 2>&1 \
	    || { tail -n 30 make.log; exit 1; }
	cd $$(FLOW_DIR)/pnr/$$* && $$(FLOW_ORFS) TBA_UNIT=$$* \
	    TBA_NETLIST=$$(abspath $$(FLOW_DIR)/unit/$$*/$$*.v) \
	    run RUN_SCRIPT=$$(abspath syn/corner_report.tcl) > report.log 2>&1 \
	    || { tail -n 30 report.log; exit 1; }
	sh tools/pnr_check.sh $$* $$(FLOW_DIR)/pnr/$$*

pnr: $$(addprefix pnr-,$$(FLOW_ALL_UNITS))
pnr-rx: $$(addprefix pnr-,$$(FLOW_RX_UNITS))
pnr-fh: $$(addprefix pnr-,$$(FLOW_FH_UNITS))

# Routed netlist against the RTL (run after pnr-UNIT)
$(addprefix equiv-,$(FLOW_ALL_UNITS)): equiv-%:
	@test -f $$(FLOW_DIR)/pnr/$$*/results/asap7/$$*/base/6_final.v || { echo "no routed netlist of $$*"; exit 1; }
	EQ_THREADS=$$(NPROC) sh tools/eqcheck_run.sh $$* $$(FLOW_DIR)/unit/$$* \
	    $$(abspath $$(FLOW_DIR)/pnr/$$*/results/asap7/$$*/base/6_final.v) \
	    $$(abspath $$(FLOW_DIR)/eq/routed_$$*) $$(FLOW_LIBS)

equiv: $$(addprefix equiv-,$$(FLOW_ALL_UNITS))
equiv-rx: $$(addprefix equiv-,$$(FLOW_RX_UNITS))
equiv-fh: $$(addprefix equiv-,$$(FLOW_FH_UNITS))

# Synthesized netlist against the RTL
$(addprefix equiv-synth-,$(FLOW_ALL_UNITS) $(FLOW_TOPS)): equiv-synth-%: synth-%
	EQ_THREADS=$$(NPROC) sh tools/eqcheck_run.sh $$* $$(FLOW_DIR)/unit/$$* $$(FLOW_DIR)/unit/$$*/$$*.v \
	    $$(abspath $$(FLOW_DIR)/eq/synth_$$*) $$(FLOW_LIBS)

equiv-synth: $$(addprefix equiv-synth-,$$(FLOW_ALL_UNITS))

# Synthesized top from unknown state through reset
gatesim: synth-tba_top
	@mkdir -p $$(FLOW_DIR)/gatesim
	TBA_CELL_VERILOG=$$(FLOW_CELL_VERILOG) TBA_GATE_NETLIST=$$(FLOW_GATE_NETLIST) \
	    poppy sim --timescale 1ns/1ps -nospecify -f $$(FLOW_GATE_LIST) --top $$(FLOW_GATE_TOP) --seed 1 \
	    > $$(FLOW_DIR)/gatesim/sim.log 2>&1 || { tail -n 30 $$(FLOW_DIR)/gatesim/sim.log; exit 1; }
	@grep -q "RESULT: PASS" $$(FLOW_DIR)/gatesim/sim.log || { tail -n 30 $$(FLOW_DIR)/gatesim/sim.log; exit 1; }
	@tail -n 3 $$(FLOW_DIR)/gatesim/sim.log

# Synthesized top in the top-level testbench, one run of the list through the
# test runner, so that its post-run model check runs on the netlist too. Only
# PASS counts, since a known issue of the RTL run does not excuse the netlist.
gatesim-top: synth-tba_top
	@mkdir -p $$(FLOW_DIR)/gatesim
	TBA_CELL_VERILOG=$$(abspath $$(FLOW_CELL_VERILOG)) TBA_GATE_NETLIST=$$(abspath $$(FLOW_GATE_NETLIST)) \
	    $$(PYTHON) dv/run_tests.py --sim template --label gate --out $$(FLOW_DIR)/gatesim \
	    --sim-cmd '$$(FLOW_GATE_SIM_CMD)' --jobs 1 --timeout $$(FLOW_GATE_TIMEOUT) \
	    $$(FLOW_GATE_TOP_RUN) > $$(FLOW_DIR)/gatesim/top.log 2>&1 || { cat $$(FLOW_DIR)/gatesim/top.log; exit 1; }
	@cat $$(FLOW_DIR)/gatesim/top.log
	@grep -q "^PASS .* $$(FLOW_GATE_TOP_RUN) " $$(FLOW_DIR)/gatesim/top.log
endef

# Gate-level tests of the receive block, on the netlist of synth-tba_rx_top:
# the reset test, and the top-level smoke run through the test runner with
# its pre-run stimulus step and post-run model check. The runner's file list
# is replaced by the gate-level one, which leaves out the binds into the
# block's inner signals. The Makefile instantiates the rules with
# $(eval $(FLOW_RX_GATE_RULES)).
FLOW_RX_GATE_LIST      = dv/gate/gate_rx_reset.f
FLOW_RX_GATE_TOP       = tb_gate_rx_reset
FLOW_RX_GATE_TOP_LIST  = dv/gate/gate_rx_top.f
FLOW_RX_GATE_TOP_RUN   = tb_rx_top:smoke
FLOW_RX_GATE_TIMEOUT  ?= 14400
FLOW_RX_GATE_NETLIST  ?= $(FLOW_DIR)/unit/tba_rx_top/tba_rx_top.v
FLOW_RX_GATE_SIM_CMD   = poppy sim --timescale 1ns/1ps $(SIM_ERRORS) -nospecify -f $(FLOW_RX_GATE_TOP_LIST) \
                         --top {top} --seed {seed} {plusargs}

define FLOW_RX_GATE_RULES
.PHONY: gatesim-rx gatesim-rx-top

# Synthesized receive block from unknown state through reset
gatesim-rx: synth-tba_rx_top
	@mkdir -p $$(FLOW_DIR)/gatesim-rx
	TBA_CELL_VERILOG=$$(FLOW_CELL_VERILOG) TBA_GATE_NETLIST=$$(FLOW_RX_GATE_NETLIST) \
	    poppy sim --timescale 1ns/1ps -nospecify -f $$(FLOW_RX_GATE_LIST) --top $$(FLOW_RX_GATE_TOP) --seed 1 \
	    > $$(FLOW_DIR)/gatesim-rx/sim.log 2>&1 || { tail -n 30 $$(FLOW_DIR)/gatesim-rx/sim.log; exit 1; }
	@grep -q "RESULT: PASS" $$(FLOW_DIR)/gatesim-rx/sim.log || { tail -n 30 $$(FLOW_DIR)/gatesim-rx/sim.log; exit 1; }
	@sed -n '/^unknown data output bits at the end/,$$$$p' $$(FLOW_DIR)/gatesim-rx/sim.log

# Synthesized receive block in its top-level testbench, one run of the list.
# A known issue of the RTL run does not excuse the netlist, so only PASS counts.
gatesim-rx-top: synth-tba_rx_top
	@mkdir -p $$(FLOW_DIR)/gatesim-rx
	TBA_CELL_VERILOG=$$(abspath $$(FLOW_CELL_VERILOG)) TBA_GATE_NETLIST=$$(abspath $$(FLOW_RX_GATE_NETLIST)) \
	    $$(PYTHON) dv/run_tests.py --sim template --label gate --out $$(FLOW_DIR)/gatesim-rx \
	    --sim-cmd '$$(FLOW_RX_GATE_SIM_CMD)' --jobs 1 --timeout $$(FLOW_RX_GATE_TIMEOUT) \
	    $$(FLOW_RX_GATE_TOP_RUN) > $$(FLOW_DIR)/gatesim-rx/top.log 2>&1 || { cat $$(FLOW_DIR)/gatesim-rx/top.log; exit 1; }
	@cat $$(FLOW_DIR)/gatesim-rx/top.log
	@grep -q "^PASS .* $$(FLOW_RX_GATE_TOP_RUN) " $$(FLOW_DIR)/gatesim-rx/top.log
endef

# Gate-level tests of the fronthaul build, on the netlist of synth-tba_fh_top:
# the reset test (both resets from unknown state, then each alone), and the
# top-level smoke run through the test runner with its model check. The
# Makefile instantiates the rules with $(eval $(FLOW_FH_GATE_RULES)).
FLOW_FH_GATE_LIST      = dv/gate/gate_fh_reset.f
FLOW_FH_GATE_TOP       = tb_gate_fh_reset
FLOW_FH_GATE_TOP_LIST  = dv/gate/gate_fh_top.f
FLOW_FH_GATE_TOP_RUN   = tb_fh_top:smoke
FLOW_FH_GATE_TIMEOUT  ?= 14400
FLOW_FH_GATE_NETLIST  ?= $(FLOW_DIR)/unit/tba_fh_top/tba_fh_top.v
FLOW_FH_GATE_SIM_CMD   = poppy sim --timescale 1ns/1ps $(SIM_ERRORS) -nospecify -f $(FLOW_FH_GATE_TOP_LIST) \
                         --top {top} --seed {seed} {plusargs}

define FLOW_FH_GATE_RULES
.PHONY: gatesim-fh gatesim-fh-top

# Synthesized fronthaul build from unknown state through each reset
gatesim-fh: synth-tba_fh_top
	@mkdir -p $$(FLOW_DIR)/gatesim-fh
	TBA_CELL_VERILOG=$$(FLOW_CELL_VERILOG) TBA_GATE_NETLIST=$$(FLOW_FH_GATE_NETLIST) \
	    poppy sim --timescale 1ns/1ps -nospecify -f $$(FLOW_FH_GATE_LIST) --top $$(FLOW_FH_GATE_TOP) --seed 1 \
	    > $$(FLOW_DIR)/gatesim-fh/sim.log 2>&1 || { tail -n 30 $$(FLOW_DIR)/gatesim-fh/sim.log; exit 1; }
	@grep -q "RESULT: PASS" $$(FLOW_DIR)/gatesim-fh/sim.log || { tail -n 30 $$(FLOW_DIR)/gatesim-fh/sim.log; exit 1; }
	@sed -n '/^unknown data output bits at the end/,$$$$p' $$(FLOW_DIR)/gatesim-fh/sim.log

# Synthesized fronthaul build in its top-level testbench, one run of the
# list. A known issue of the RTL run does not excuse the netlist.
gatesim-fh-top: synth-tba_fh_top
	@mkdir -p $$(FLOW_DIR)/gatesim-fh
	TBA_CELL_VERILOG=$$(abspath $$(FLOW_CELL_VERILOG)) TBA_GATE_NETLIST=$$(abspath $$(FLOW_FH_GATE_NETLIST)) \
	    $$(PYTHON) dv/run_tests.py --sim template --label gate --out $$(FLOW_DIR)/gatesim-fh \
	    --sim-cmd '$$(FLOW_FH_GATE_SIM_CMD)' --jobs 1 --timeout $$(FLOW_FH_GATE_TIMEOUT) \
	    $$(FLOW_FH_GATE_TOP_RUN) > $$(FLOW_DIR)/gatesim-fh/top.log 2>&1 || { cat $$(FLOW_DIR)/gatesim-fh/top.log; exit 1; }
	@cat $$(FLOW_DIR)/gatesim-fh/top.log
	@grep -q "^PASS .* $$(FLOW_FH_GATE_TOP_RUN) " $$(FLOW_DIR)/gatesim-fh/top.log
endef
