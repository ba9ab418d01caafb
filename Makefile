# Prato-HBMC build targets
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
# Yosys and slang size their thread pools from every core of the machine, whatever the CPU affinity
export YOSYS_MAX_THREADS ?= $(JOBS)
# threads of the OpenROAD flow
NUM_CORES ?= $(JOBS)
export NUM_CORES
VERILATOR ?= verilator
# Verilator options of the testbench build, which the planted-fault builds set
VL_FLAGS ?=
# optimisation of the testbench build, lowered for the planted-fault builds
# The slow files also get -g0, which is the default. It keeps their precompiled header's command apart
# from the fast one's, because ccache would otherwise hand one header's output to both.
VL_OPT ?=
TB_BIN := $(BUILD)/dv/obj/phc_tb
COV_BIN := $(BUILD)/cov/obj/phc_tb
export TMPDIR := /tmp

RTL_F := rtl/phc_top.f
SYN_F := syn/asap7/asap7.f
# simulation model of the ASAP7 register-file macro, for checking the synthesis build
MACRO_SIM := syn/asap7/sim/fakeregfile_64x64.v
TB_F := -f dv/tb/dev.f -f dv/tb/tb.f -f dv/tb/regs_dpi.f -f dv/checkers/checkers.f

.PHONY: all ci lint test test-plain unit unit-btt selftest elab flops model formal coverage mutant-base mutants synth synth-units pnr pnr-report gate-sim gate-x clean tb

all: lint elab test

# each stage with its wall time, some of them side by side
ci:
	scripts/run_ci.sh $(BUILD)/ci

# every RTL and include file, and the synthesis wrapper and macro model, as Verible formats them
FORMAT_FILES := $(sort $(shell find rtl -name '*.v') $(wildcard rtl/include/*.vh syn/asap7/*.v syn/asap7/sim/*.v))

# verible-verilog-format --verify exits 0 on a file it cannot parse and only reports the syntax error,
# so any message fails the check as well as the exit code.
lint:
	@command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format not found"; exit 1; }
	@status=0; \
	for file in $(FORMAT_FILES); do \
	  message=$$(verible-verilog-format --verify $$file 2>&1 > /dev/null); \
	  if [ $$? -ne 0 ] || [ -n "$$message" ]; then \
	    echo "format check failed: $$file"; \
	    echo "$$message"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
	$(VERILATOR) --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module phc_top
	$(VERILATOR) --lint-only -Wall -Irtl/include -f $(SYN_F) $(MACRO_SIM) --top-module phc_top
	slang --threads $(JOBS) --top phc_top -Irtl/include -f $(RTL_F) -q
	slang --threads $(JOBS) --top phc_top -Irtl/include -f $(SYN_F) $(MACRO_SIM) -q

TB_DEPS := $(shell find rtl dv/tb dv/checkers sw -name '*.v' -o -name '*.sv' -o -name '*.svh' -o -name '*.vh' -o -name '*.f' -o -name '*.c' -o -name '*.h')
TESTS := $(BUILD)/tests

# testbench build: $(1) output folder, $(2) extra Verilator options
# The duplicate-logic search of Verilator's gate pass takes nine tenths of the conversion time and
# merges nothing in this design, so -fno-dedup turns it off. The C++ written is the same.
define tb_build
	mkdir -p $(1)
	$(VERILATOR) --cc --exe --main --timing --assert -Wall -Wno-fatal -fno-dedup $(VL_FLAGS) $(2) -Irtl/include -f $(RTL_F) $(TB_F) \
	  --top-module phc_tb_top -Mdir $(1) -o phc_tb > $(1)/build.log 2>&1 \
	  || (tail -40 $(1)/build.log; exit 1)
	$(MAKE) -C $(1) -f Vphc_tb_top.mk -f $(CURDIR)/scripts/tb_build.mk -j $(JOBS) \
	  $(if $(VL_OPT),OPT_FAST=$(VL_OPT) OPT_SLOW="$(VL_OPT) -g0" OPT_GLOBAL=$(VL_OPT)) \
	  >> $(1)/build.log 2>&1 || (tail -40 $(1)/build.log; exit 1)
endef

tb: $(TB_BIN)

$(TB_BIN): $(TB_DEPS)
	$(call tb_build,$(BUILD)/dv/obj,)

$(COV_BIN): $(TB_DEPS)
	$(call tb_build,$(BUILD)/cov/obj,--coverage-line --coverage-user)

# every test list on the coverage build, so that make coverage reads the data of these runs
# The three builds go side by side up to the job count, since the coverage build leaves cores idle.
test:
	$(MAKE) --no-print-directory -j$(JOBS) $(COV_BIN) unit selftest
	rm -rf $(TESTS)
	mkdir -p $(TESTS)/cov
	cat dv/tests.list dv/tests_*.list > $(BUILD)/all_tests.list
	scripts/run_tests.sh $(COV_BIN) $(BUILD)/all_tests.list dv/known_issues.list $(TESTS) $(JOBS) $(TESTS)/cov

# the same lists on the plain build, faster where coverage is not wanted
test-plain: $(TB_BIN) unit selftest
	cat dv/tests.list dv/tests_*.list > $(BUILD)/all_tests.list
	scripts/run_tests.sh $(TB_BIN) $(BUILD)/all_tests.list dv/known_issues.list $(BUILD)/tests-plain $(JOBS)

unit: unit-btt

unit-btt:
	mkdir -p $(BUILD)/btt
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Irtl/include --top-module phc_btt_tb \
	  -Mdir $(BUILD)/btt/obj -o phc_btt_tb -j $(JOBS) -f rtl/btt/btt.f dv/checkers/phc_btt_chk.sv \
	  $(if $(VL_OPT),-MAKEFLAGS "OPT_FAST=$(VL_OPT) OPT_SLOW=$(VL_OPT) OPT_GLOBAL=$(VL_OPT)") \
	  dv/unit/btt/phc_btt_tb.sv > $(BUILD)/btt_build.log 2>&1 || (tail -30 $(BUILD)/btt_build.log; exit 1)
	$(BUILD)/btt/obj/phc_btt_tb | tee $(BUILD)/btt_unit.log | tail -3
	@grep -qE '^[1-9][0-9]* passed, 0 failed' $(BUILD)/btt_unit.log

# reset values against the register constraints, then the device model and clock generator against
# their own rules, every warning fatal
selftest:
	python3 scripts/check_reset_values.py rtl/include/phc_regmap.vh
	mkdir -p $(BUILD)/selftest
	$(VERILATOR) --binary --timing -Irtl/include --top-module phc_dev_selftest \
	  -Mdir $(BUILD)/selftest/obj -o phc_dev_selftest -j $(JOBS) -f dv/tb/dev.f \
	  dv/tb/dev_selftest/phc_dev_selftest.sv > $(BUILD)/selftest/build.log 2>&1 \
	  || (tail -30 $(BUILD)/selftest/build.log; exit 1)
	$(BUILD)/selftest/obj/phc_dev_selftest > $(BUILD)/selftest/run.log 2>&1 \
	  || (grep 'SELFTEST FAIL' $(BUILD)/selftest/run.log; tail -3 $(BUILD)/selftest/run.log; exit 1)
	@! grep 'SELFTEST FAIL' $(BUILD)/selftest/run.log
	@grep -E '^dev selftest: [1-9][0-9]* checks, 0 failures' $(BUILD)/selftest/run.log

elab:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -p "read_slang --threads $(JOBS) -Irtl/include -f $(RTL_F) --top phc_top; \
	  script scripts/elab.ys"

# flop bits per unit and register group, before technology mapping
flops:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/flops.log -p "read_slang --threads $(JOBS) -Irtl/include -f $(SYN_F) $(MACRO_SIM) \
	  --top phc_top; script scripts/flops.ys; write_json $(BUILD)/flops.json"
	scripts/flop_groups.py $(BUILD)/flops.json | tee $(BUILD)/flops.txt

model:
	scripts/run_model.sh $(BUILD)/model $(JOBS)

formal:
	scripts/run_formal.sh $(BUILD)/formal $(JOBS)

coverage:
	scripts/run_coverage.sh $(TESTS)

# the untouched tree's build, which fills the compiler cache of the planted-fault copies
MUTANT_BASE := $(BUILD)/mutants/base/ready

$(MUTANT_BASE): $(TB_DEPS) $(shell find dv/unit -type f) Makefile scripts/mutants.sh scripts/tb_build.mk
	scripts/mutants.sh base $(BUILD)/mutants $(JOBS)

mutant-base: $(MUTANT_BASE)

mutants: $(MUTANT_BASE)
	scripts/mutants.sh run dv/mutants.tsv $(BUILD)/mutants $(JOBS)

synth:
	scripts/run_synth.sh $(BUILD)/synth

# each layout unit synthesized alone and timed with its port budgets, the scheduler first as the longest
SYNTH_UNITS := phc_sch phc_sch_rq phc_sch_wq phc_rrp phc_btt phc_fe phc_regs phc_fpu phc_ref

synth-units:
	scripts/run_synth_units.sh $(BUILD)/synth-units $(JOBS) $(or $(PHC_UNIT),$(SYNTH_UNITS))

# gate-level checks of the netlist that make synth left in $(BUILD)/synth
GATE_TEST ?= smoke
GATE_SEED ?= 1

gate-sim:
	scripts/run_gate_sim.sh $(BUILD)/synth $(BUILD)/gate_sim $(GATE_TEST) $(GATE_SEED) $(JOBS)

gate-x:
	scripts/run_gate_x.sh $(BUILD)/synth $(BUILD)/gate_x

# smallest first, the scheduler after the queue runs whose abstracts it places
PNR_UNITS := phc_ref phc_fpu phc_regs phc_fe phc_btt phc_rrp phc_sch_wq phc_sch_rq phc_sch

pnr:
	scripts/run_pnr.sh $(BUILD)/pnr $(or $(PHC_UNIT),$(PNR_UNITS))

pnr-report:
	scripts/pnr_report.py $(BUILD)/pnr $(or $(PHC_UNIT),$(PNR_UNITS))

clean:
	rm -rf $(BUILD)
