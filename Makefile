# Touba-LPHY build and test targets. Tool commands come from tools/flow.mk.

NPROC  ?= $(shell nproc 2>/dev/null || echo 2)
PYTHON ?= python3
BUILD  := build

include tools/flow.mk

RTL_LIST    := rtl/tba.f
MODEL_LIST  := rtl/tba_models.f
TOP         := tba_top
VLT_WAIVERS := rtl/lint/verilator.vlt

# The downlink block's two builds (DMA and fronthaul ingress) and the receive
# block are linted, elaborated and synthesized apart, each from its own file
# list.
RX_TOP      := tba_rx_top
RX_RTL_LIST := rtl/tba_rx.f
FH_TOP      := tba_fh_top
FH_RTL_LIST := rtl/tba_fh.f
BLOCKS      := $(TOP) $(FH_TOP) $(RX_TOP)
list_of      = $(if $(filter $(RX_TOP),$(1)),$(RX_RTL_LIST),$(if $(filter $(FH_TOP),$(1)),$(FH_RTL_LIST),$(RTL_LIST)))

.PHONY: all ci regress timing20 rx-release lint lint-verilator lint-slang elab test test-sim test-verilator test-model \
        coverage formal synth pnr mutants clean

all: lint elab test

# Everything CI runs, in phases that each fill the cores: the lints, the
# design lint, the model self-tests and the proofs side by side, then the
# landing's run lists in the two simulators, the mutants, and last the
# coverage report on the second simulator's data.
ci:
	$(MAKE) --no-print-directory -j$(NPROC) lint-verilator lint-slang elab test-model formal
	$(MAKE) --no-print-directory test-sim RUN_FLAGS=--lean
	$(MAKE) --no-print-directory test-verilator RUN_FLAGS=--lean
	$(MAKE) --no-print-directory mutants
	$(MAKE) --no-print-directory coverage

# LINT
lint: lint-verilator lint-slang

lint-verilator: $(addprefix lint-verilator-,$(BLOCKS))
lint-slang: $(addprefix lint-slang-,$(BLOCKS))

lint-verilator-%:
	verilator --lint-only -Wall --top-module $* $(VLT_WAIVERS) -f $(MODEL_LIST) -f $(call list_of,$*)

lint-slang-%:
	slang --top $* -Werror --error-limit 0 \
	    -f $(MODEL_LIST) -f $(call list_of,$*)

# ELABORATION BY SYNTHESIS
elab: $(addprefix elab-,$(BLOCKS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(SYN_LINT) --top $* $(call syn_lint_models,$(shell cat $(MODEL_LIST))) -f $(call list_of,$*) \
	    > $(BUILD)/elab/$*.log 2>&1 || { cat $(BUILD)/elab/$*.log; exit 1; }
	@tail -n 5 $(BUILD)/elab/$*.log

# TESTS
# A landing runs the .tests lists: every distinct case once, with a line kept
# to one simulator by @in= (the frame-long runs). A release runs the .release
# lists too, every line in both simulators. CI runs lean (RUN_FLAGS=--lean):
# a passing run keeps its logs and coverage data, and a model keeps its binary.
RUN_FLAGS ?=

test: test-model test-sim test-verilator

test-sim:
	$(PYTHON) dv/run_tests.py --sim template --label $(SIM_NAME) --sim-cmd '$(SIM_CMD)' \
	    --jobs $(NPROC) $(RUN_FLAGS) $(TESTS)

# The second simulator runs with coverage counting, so its data serves the
# coverage report without another run. Every passing run, unit or top level,
# leaves one coverage.dat.
test-verilator:
	rm -rf $(BUILD)/test/verilator/*/*/coverage.dat
	$(PYTHON) dv/run_tests.py --sim verilator --coverage --label verilator --jobs $(NPROC) \
	    --timeout 1800 $(RUN_FLAGS) $(TESTS)

test-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model dv/rxmodel dv/unit/ddc dv/unit/prach

# RELEASE REGRESSION
# Every case and seed of both lists in both simulators, the 20-frame runs
# included. Both simulators run even when the first one fails.
REGRESS_DIR := $(BUILD)/regress

regress:
	@rc=0; \
	$(PYTHON) dv/run_tests.py --sim template --label $(SIM_NAME) --sim-cmd '$(SIM_CMD)' \
	    --list tests,release --every-sim --jobs $(NPROC) --timeout 7200 --out $(REGRESS_DIR) $(TESTS) || rc=1; \
	$(PYTHON) dv/run_tests.py --sim verilator --label verilator \
	    --list tests,release --every-sim --jobs $(NPROC) --timeout 14400 --out $(REGRESS_DIR) $(TESTS) || rc=1; \
	exit $$rc

# 20-FRAME TIMING (two runs of about 98 million cycles and two relock runs,
# part of the release regression, here in the team's simulator alone)
TIMING20_RUNS := tb_top:frames20 tb_top:full_load20 tb_top:relock_same_phase tb_top:relock_one_off

timing20:
	$(PYTHON) dv/run_tests.py --sim template --label $(SIM_NAME) --sim-cmd '$(SIM_CMD)' \
	    --list release --jobs $(NPROC) --timeout 7200 --out $(BUILD)/release $(TIMING20_RUNS)

# RECEIVE BLOCK RELEASE RUNS (the receive top level's release list, part of the
# release regression, here in the team's simulator alone)
rx-release:
	$(PYTHON) dv/run_tests.py --sim template --label $(SIM_NAME) --sim-cmd '$(SIM_CMD)' \
	    --list release --jobs $(NPROC) --timeout 3600 --out $(BUILD)/release-rx tb_rx_top

# COVERAGE
# Line and branch figures of the RTL and the test plan's bins, from the
# coverage data of every passing Verilator run merged into one file.
COV_DIR := $(BUILD)/coverage

coverage:
	$(PYTHON) scripts/coverage_report.py --data $(BUILD)/test/verilator --out $(COV_DIR) --jobs $(NPROC)

# FORMAL
# Every proof runs from formal/, where its file paths start. A proof passes
# only when SymbiYosys reports PASS for every task.
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

formal-%:
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$*
	cd formal && sby -f --prefix ../$(BUILD)/formal/$* $*.sby > ../$(BUILD)/formal/$*.log 2>&1 \
	    || { tail -n 20 ../$(BUILD)/formal/$*.log; exit 1; }
	@grep -E "DONE \(" $(BUILD)/formal/$*.log
	@! grep -E "DONE \((FAIL|UNKNOWN|TIMEOUT|ERROR)" $(BUILD)/formal/$*.log

# MUTANTS (deliberate one-line faults, each run against its named test)
mutants:
	$(PYTHON) scripts/mutants.py run --sim-cmd '$(SIM_CMD)' --jobs $(NPROC)
	$(PYTHON) scripts/mutants.py run --sim-cmd '$(SIM_CMD)' --jobs $(NPROC) \
	    --table dv/mutants/test_bugs.tsv

# SYNTHESIS (full size, storage report)
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_MACROS := fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram7_128x64 \
                fakeram7_256x256 fakeram7_64x256
SYN_LIBS := $(addprefix $(ASAP7_LIB)/,asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
              asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
              asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib) \
            $(foreach m,$(ASAP7_MACROS),$(ASAP7_LIB)/$(m).lib)
SYN_SDC  := syn/tba.sdc

# Each block is synthesized alone and its storage counted against 1.1 Mbit:
# the requirements' limit for the downlink block, which holds for both of its
# builds, and the receive block's own budget. The report also splits the storage by unit and RAM wrapper from the
# netlist. It is written to a file first, so that its exit status is the
# rule's. A missed or missing timing estimate, or a relaxed clock, fails the
# block before the storage count.
synth: $(addprefix synth-block-,$(BLOCKS))

synth-block-%: SYN_TOP = $*
synth-block-%: SYN_LIST = $(call list_of,$*)
synth-block-%: SYN_OUT = $(BUILD)/synth/$*
synth-block-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_OUT)
	$(SYN_RUN) > $(SYN_OUT)/synth.log 2>&1 || { tail -n 30 $(SYN_OUT)/synth.log; exit 1; }
	@$(SYN_SUMMARY)
	@$(SYN_CHECK)
	verilator --json-only --top-module $* -Mdir $(SYN_OUT)/tree -f $(MODEL_LIST) -f $(SYN_LIST)
	$(PYTHON) scripts/storage_report.py --tree $(SYN_OUT)/tree/V$*.tree.json \
	    --cells $(SYN_OUT)/cells.txt --netlist $(SYN_OUT)/$*.v --top $* --limit 1100000 \
	    > $(SYN_OUT)/storage.txt; status=$$?; cat $(SYN_OUT)/storage.txt; exit $$status

# IMPLEMENTATION (unit synthesis, layout, equivalence, gate-level tests; rules in tools/flow.mk)
$(eval $(FLOW_RULES))
$(eval $(FLOW_RX_GATE_RULES))
$(eval $(FLOW_FH_GATE_RULES))

clean:
	rm -rf $(BUILD)
