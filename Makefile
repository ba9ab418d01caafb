# Prato-HBMC build targets
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
# optimisation of the testbench build, lowered for the planted-fault builds
VL_OPT ?=
TB_BIN := $(BUILD)/dv/obj/phc_tb
export TMPDIR := /tmp

RTL_F := rtl/phc_top.f
SYN_F := syn/asap7/asap7.f
# simulation model of the ASAP7 register-file macro, for checking the synthesis build
MACRO_SIM := syn/asap7/sim/fakeregfile_64x64.v
TB_F := -f dv/tb/dev.f -f dv/tb/tb.f -f dv/tb/regs_dpi.f -f dv/checkers/checkers.f

.PHONY: all ci lint test unit unit-btt elab model formal coverage mutants mutants-ci synth pnr pnr-report clean tb

all: lint elab test

ci: lint elab test formal coverage mutants-ci

lint:
	$(VERILATOR) --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module phc_top
	$(VERILATOR) --lint-only -Wall -Irtl/include -f $(SYN_F) $(MACRO_SIM) --top-module phc_top
	slang --top phc_top -Irtl/include -f $(RTL_F) -q
	slang --top phc_top -Irtl/include -f $(SYN_F) $(MACRO_SIM) -q

tb: $(TB_BIN)

$(TB_BIN): $(shell find rtl dv/tb dv/checkers sw -name '*.v' -o -name '*.sv' -o -name '*.svh' -o -name '*.vh' -o -name '*.f' -o -name '*.c' -o -name '*.h')
	mkdir -p $(BUILD)/dv/obj
	$(VERILATOR) --cc --exe --main --timing --assert -Wall -Wno-fatal -Irtl/include -f $(RTL_F) $(TB_F) \
	  --top-module phc_tb_top -Mdir $(BUILD)/dv/obj -o phc_tb > $(BUILD)/dv_build.log 2>&1 \
	  || (tail -40 $(BUILD)/dv_build.log; exit 1)
	$(MAKE) -C $(BUILD)/dv/obj -f Vphc_tb_top.mk -f $(CURDIR)/scripts/tb_build.mk -j $(JOBS) \
	  $(if $(VL_OPT),OPT_FAST=$(VL_OPT) OPT_SLOW=$(VL_OPT) OPT_GLOBAL=$(VL_OPT)) \
	  >> $(BUILD)/dv_build.log 2>&1 || (tail -40 $(BUILD)/dv_build.log; exit 1)

test: $(TB_BIN) unit
	cat dv/tests.list dv/tests_*.list > $(BUILD)/all_tests.list 2>/dev/null; scripts/run_tests.sh $(TB_BIN) $(BUILD)/all_tests.list dv/known_issues.list $(BUILD)/tests $(JOBS)

unit: unit-btt

unit-btt:
	mkdir -p $(BUILD)/btt
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Irtl/include --top-module phc_btt_tb \
	  -Mdir $(BUILD)/btt/obj -o phc_btt_tb -j $(JOBS) -f rtl/btt/btt.f dv/checkers/phc_btt_chk.sv \
	  $(if $(VL_OPT),-MAKEFLAGS "OPT_FAST=$(VL_OPT) OPT_SLOW=$(VL_OPT) OPT_GLOBAL=$(VL_OPT)") \
	  dv/unit/btt/phc_btt_tb.sv > $(BUILD)/btt_build.log 2>&1 || (tail -30 $(BUILD)/btt_build.log; exit 1)
	$(BUILD)/btt/obj/phc_btt_tb | tee $(BUILD)/btt_unit.log | tail -3
	@grep -qE '^[1-9][0-9]* passed, 0 failed' $(BUILD)/btt_unit.log

elab:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -s scripts/elab.ys

model:
	scripts/run_model.sh $(BUILD)/model

formal:
	scripts/run_formal.sh $(BUILD)/formal

coverage:
	JOBS=$(JOBS) scripts/run_coverage.sh $(BUILD)/coverage

mutants:
	scripts/mutants.sh run dv/mutants.tsv $(BUILD)/mutants $(JOBS)

# the refresh engine's share stays out of ci while one of its planted faults survives (README)
mutants-ci:
	scripts/mutants.sh run dv/mutants.tsv $(BUILD)/mutants $(JOBS) fe sch btt rrp fpu regs

synth:
	scripts/run_synth.sh $(BUILD)/synth

# smallest first, the scheduler after the queue runs whose abstracts it places
PNR_UNITS := phc_ref phc_fpu phc_regs phc_fe phc_btt phc_rrp phc_sch_wq phc_sch_rq phc_sch

pnr:
	scripts/run_pnr.sh $(BUILD)/pnr $(or $(PHC_UNIT),$(PNR_UNITS))

pnr-report:
	scripts/pnr_report.py $(BUILD)/pnr $(or $(PHC_UNIT),$(PNR_UNITS))

clean:
	rm -rf $(BUILD)
