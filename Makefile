# Ralstonite-FAB build and check targets, run from the repository root

SHELL := /bin/bash
export TMPDIR := /tmp

T ?=
PRIMITIVES := $(basename $(notdir $(wildcard rtl/lib/rsf_*.v)))
MODELS := $(wildcard dv/model/*.m)
BUILD := build

.PHONY: all ci lint lint-top lint-lib test test-pdk coverage elab formal audit model mutants synth gls pnr clean

all: ci

# Lint, elab and the proofs take a core or two beside the tests, which size
# themselves to every core. Coverage and the deliberate faults follow once
# the tests are done.
ci:
	status=0; \
	$(MAKE) -j4 --output-sync=target lint test elab formal || status=1; \
	$(MAKE) coverage || status=1; \
	$(MAKE) mutants || status=1; \
	exit $$status

# lint

lint: lint-top lint-lib
	scripts/check_regs.py

lint-top:
	verilator --lint-only -Wall rtl/lint.vlt -f rtl/rsf.f --top-module rsf_top
	slang -q -Werror -f rtl/rsf.f --top rsf_top

lint-lib:
	@set -e; for top in $(PRIMITIVES); do \
	  echo "lint $$top"; \
	  verilator --lint-only -Wall rtl/lint.vlt -f rtl/lib.f --top-module $$top; \
	  slang -q -Werror -f rtl/lib.f --top $$top; \
	done

# simulation

test:
	scripts/run_tests.sh $(T)

# RTL line and branch coverage over every test with the cover points of the
# test plan, target 90%, exclusions with their reasons in dv/coverage_exclusions.tsv
coverage:
	mkdir -p $(BUILD)
	TEST_OUT=$(BUILD)/coverage scripts/coverage.sh

# the RAM wrappers' macro tilings against the PDK's SRAM models, outside CI
test-pdk:
	@test -d "$(PDK_ROOT)/ihp-sg13g2" || { echo "PDK_ROOT does not name an IHP SG13G2 install"; exit 1; }
	TEST_LIST=dv/tests_pdk.list scripts/run_tests.sh $(T)

# structural checks on the elaborated design

# Any multiple-driver warning fails the target, even where a later pass has
# removed the driver.
elab:
	mkdir -p $(BUILD)/elab
	timeout 1800 yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	! grep -i -B1 -A2 'multiple conflicting drivers' $(BUILD)/elab/yosys.log

# formal proofs

# Every .sby under dv/formal is one proof, run two at a time. Only a pass
# counts, so a failed, unknown, timed-out or broken run fails the target.
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_TIMEOUT ?= 1800

formal:
	@test -n "$(FORMAL_PROOFS)" || { echo "no proofs in dv/formal"; exit 1; }
	@$(MAKE) -k -j2 --no-print-directory --output-sync=target $(FORMAL_PROOFS:%=formal-%)

formal-%: dv/formal/%.sby
	@mkdir -p $(BUILD)/formal
	@engine=$$(sed -n '/^\[engines\]/{n;p;q}' $<); \
	mode=$$(sed -n 's/^mode *//p' $<); \
	depth=$$(sed -n 's/^depth *//p' $<); \
	span="full"; \
	if [ "$$mode" != prove ]; then span="bounded, depth $${depth:-20}"; fi; \
	timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$* $< > $(BUILD)/formal/$*.log 2>&1; \
	rc=$$?; \
	result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(BUILD)/formal/$*.log | tail -1); \
	if [ $$rc -eq 124 ]; then result=TIMEOUT; fi; \
	printf 'formal %-13s %-8s %-16s %s\n' $* "$${result:-ERROR}" "$$engine" "$$span"; \
	[ $$rc -eq 0 ] && [ "$$result" = PASS ]

# register audit, rewrites doc/register_audit.rst and fails on a flop no rule explains
audit:
	scripts/reg_audit.py

# protocol models, outside CI

model:
	@test -n "$(MODELS)" || { echo "no models in dv/model"; exit 1; }
	@set -e; mkdir -p $(BUILD)/model; for model in $(MODELS); do \
	  name=$$(basename $$model .m); \
	  echo "model $$name"; \
	  rumur --threads 2 --output $(BUILD)/model/$$name.c $$model; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  timeout 300 $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1 \
	    || { tail -30 $(BUILD)/model/$$name.log; echo "model $$name failed or timed out"; exit 1; }; \
	  grep -q "No error found" $(BUILD)/model/$$name.log; \
	  grep "states, " $(BUILD)/model/$$name.log; \
	done

# deliberate one-line faults

mutants:
	scripts/mutants.sh

# synthesis, fanout repair and timing at the slow corner, outside CI

RSF_TOP ?= rsf_top
export RSF_TOP
NETLIST := build/synth/$(RSF_TOP).v

$(NETLIST): $(wildcard rtl/*.f rtl/*/*.v rtl/include/*.vh) syn/synth.tcl syn/macros.tcl
	mkdir -p build/synth
	yosys -q -l build/synth/yosys.log -c syn/synth.tcl

synth: $(NETLIST)
	openroad -no_splash -exit syn/timing.tcl > build/synth/openroad.log 2>&1 \
	  || { tail -30 build/synth/openroad.log; exit 1; }
	head -2 build/synth/$(RSF_TOP)_timing.rpt
	cat build/synth/$(RSF_TOP)_units.rpt

# gate-level reset run in Icarus on the same netlist, outside CI

SG13_REF = $(PDK_ROOT)/ihp-sg13g2/libs.ref
RSF_MACROS := $(shell sed -n 's/^ *\(RM_IHPSG13_[A-Za-z0-9_]*\)$$/\1/p' syn/macros.tcl)
GLS_MODELS = $(SG13_REF)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
             $(SG13_REF)/sg13g2_stdcell/verilog/sg13g2_udp.v \
             $(SG13_REF)/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
             $(SG13_REF)/sg13g2_sram/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
             $(SG13_REF)/sg13g2_sram/verilog/RM_IHPSG13_2P_core_behavioral_ideal.v \
             $(foreach macro,$(RSF_MACROS),$(SG13_REF)/sg13g2_sram/verilog/$(macro).v)

# Icarus reports every specify path of the cell models it skips, so those
# lines are dropped from the build log.
gls: $(NETLIST)
	mkdir -p $(BUILD)/gls
	iverilog -g2005 -gno-specify -Irtl/include -s tb_gls_$(RSF_TOP) -o $(BUILD)/gls/$(RSF_TOP).vvp \
	  dv/gls/tb_gls_$(RSF_TOP).v $(wildcard dv/gls/rsf_*.v) build/synth/$(RSF_TOP)_gls.v $(GLS_MODELS) 2>&1 \
	  | grep -v 'sorry: ifnone with an edge-sensitive path' ; test $${PIPESTATUS[0]} -eq 0
	vvp -n $(BUILD)/gls/$(RSF_TOP).vvp > $(BUILD)/gls/$(RSF_TOP).log 2>&1; \
	  grep -E '^(ERROR|TEST)' $(BUILD)/gls/$(RSF_TOP).log | tail -20; \
	  grep -q '^TEST PASSED$$' $(BUILD)/gls/$(RSF_TOP).log

# stuck-at coverage of the checked primitives, outside CI

# kyupy 0.0.6 needs Python 3.12 or newer, and python3 on PATH can be older.
FAULTSIM_PYTHON ?= /usr/bin/python3.13
FAULTSIM_VENV := $(BUILD)/faultsim/venv

.PHONY: faultsim

faultsim:
	mkdir -p $(BUILD)/faultsim
	$(FAULTSIM_VENV)/bin/python -c 'import kyupy' 2>/dev/null || { \
	  $(FAULTSIM_PYTHON) -m venv $(FAULTSIM_VENV) && \
	  $(FAULTSIM_VENV)/bin/pip install -q kyupy==0.0.6; }
	rm -f $(BUILD)/faultsim/*.v
	yosys -q -l $(BUILD)/faultsim/yosys.log -c syn/faultsim.tcl
	$(FAULTSIM_VENV)/bin/python scripts/faultsim.py

# full fault-injection campaign of 10,000 flips, outside CI

CAMPAIGN_DIR := $(BUILD)/campaign
CAMPAIGN_FLIPS ?= 10000

.PHONY: campaign inject-sites

campaign:
	mkdir -p $(CAMPAIGN_DIR)
	verilator --binary --timing --assert -Wall -j 2 --top-module tb_top_fault_campaign \
	  rtl/lint.vlt dv/verilator_tb.vlt -f dv/top/top_fault_campaign/test.f \
	  -Mdir $(CAMPAIGN_DIR)/obj -o sim > $(CAMPAIGN_DIR)/build.log 2>&1 \
	  || { tail -30 $(CAMPAIGN_DIR)/build.log; exit 1; }
	$(CAMPAIGN_DIR)/obj/sim +flips=$(CAMPAIGN_FLIPS) > $(CAMPAIGN_DIR)/run.log 2>&1; \
	  status=$$?; \
	  grep -E '^(MISS|unit|latency|FSM|flips|TARGET)|TEST FAILED|%Error' $(CAMPAIGN_DIR)/run.log; \
	  [ $$status -eq 0 ] && grep -q '^TEST PASSED$$' $(CAMPAIGN_DIR)/run.log \
	    && ! grep -qE '%Error|Assertion failed' $(CAMPAIGN_DIR)/run.log

# regenerate the committed injection sites after a change to the RTL hierarchy

inject-sites:
	scripts/gen_inject.py

# stock OpenROAD flow, outside CI

PNR_DIR ?= $(BUILD)/pnr

PNR_UNITS ?= rsf_spr rsf_crd_dst rsf_rob rsf_rsm rsf_crd_src rsf_ing rsf_crd_msg rsf_csr \
             rsf_crd_sched rsf_cal rsf_crd_ctl rsf_sm

# Every unit laid out, then the gate-level reset run on the netlist of make synth
pnr:
	status=0; \
	scripts/pnr.sh $(PNR_DIR) $(PNR_UNITS) || status=1; \
	$(MAKE) gls || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)
