# Build, lint and test targets of the block.

BUILDS    := large small
BUILD_DIR := build
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
JOBS      ?= $(shell nproc 2>/dev/null || echo 2)
SHELL     := /bin/bash

include tools/tools.mk

.PHONY: all ci ci-targets lint test test-suite regress coverage elab synth pnr equivalence model mutants formal formal-report formal-proofs formal-sva gate-sim clean

all: ci

# CONTINUOUS INTEGRATION
# The targets run at once and share JOBS cores through the make jobserver.
# Lint, elab and coverage print when they end (-O), test and mutants as they
# go with their lines marked, -k lets every target finish, and the summary
# gives each one's status and wall time, then the test, coverage and mutant
# counts (lint and elab count one each) and the mutant table's outcomes.
ci:
	@rm -rf $(BUILD_DIR)/ci
	@mkdir -p $(BUILD_DIR)/ci
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -O -j$(JOBS) ci-targets; status=$$?; \
	echo "---- ci summary ($(JOBS) cores)"; \
	passed=0; failed=0; \
	for target in lint test elab coverage formal mutants; do \
	  if [ -f $(BUILD_DIR)/ci/$$target ]; then cat $(BUILD_DIR)/ci/$$target; \
	  else echo "$$target: did not finish"; status=1; fi; \
	  counts=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD_DIR)/ci/$$target.log 2>/dev/null | tail -1); \
	  if [ -n "$$counts" ]; then \
	    passed=$$(( passed + $$(echo "$$counts" | cut -d' ' -f1) )); \
	    failed=$$(( failed + $$(echo "$$counts" | cut -d' ' -f3) )); \
	  elif grep -q ': ok' $(BUILD_DIR)/ci/$$target 2>/dev/null; then passed=$$(( passed + 1 )); \
	  else failed=$$(( failed + 1 )); fi; \
	done; \
	grep -h '^table: ' $(BUILD_DIR)/ci/mutants.log 2>/dev/null | sed 's/^/mutant /'; \
	echo "ci: $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	echo "$$passed passed, $$failed failed"; \
	exit $$status

ci-targets: lint test elab coverage formal mutants

# timed(name, command): runs the command with its lines marked by the name,
# records its status and wall time
timed = mkdir -p $(BUILD_DIR)/ci; start=$$(date +%s); \
  { $(2); } 2>&1 | tee $(BUILD_DIR)/ci/$(1).log | sed -u 's/^/$(1) | /'; status=$${PIPESTATUS[0]}; \
  if [ $$status -eq 0 ]; then result=ok; else result="FAILED ($$status)"; fi; \
  echo "$(1): $$result, $$(( $$(date +%s) - start )) s" | tee $(BUILD_DIR)/ci/$(1); \
  exit $$status

# LINT
# Verilator -Wall and slang on each shipped build, design and checkers.
lint:
	@$(call timed,lint,$(MAKE) --no-print-directory -k $(addprefix lint-,$(BUILDS)))

lint-%:
	$(VERILATOR) --lint-only -Wall --assert --top-module ndp_top -f rtl/$*.f -f rtl/chk.f
	$(SLANG) --top ndp_top -f rtl/$*.f -f rtl/chk.f

# TESTS
# One run of the suite on models with coverage counters serves both targets.
# The run itself always succeeds, so coverage is reported even when a test
# fails, and test then takes the run's status. The tests listed in
# dv/tests/regress_only.txt are left to make regress.
test: test-suite
	@grep -q '^test: ok' $(BUILD_DIR)/ci/test

test-suite:
	+@( $(call timed,test,$(PYTHON) dv/run.py --all --skip-regress --coverage --timeout 1800) ) || true

# REGRESSION (outside CI)
# The tests of dv/tests/regress_only.txt on models without coverage counters.
regress:
	$(PYTHON) dv/run.py --regress --timeout 7200

# COVERAGE
# Line and branch figures per unit and cover-point hits of the test run.
coverage: test-suite
	@$(call timed,coverage,$(PYTHON) dv/coverage/report.py)

# SYNTHESIS ELABORATION
elab:
	@$(call timed,elab,$(MAKE) --no-print-directory -k $(addprefix elab-,$(BUILDS)))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab-$*
	@if $(call elab_run,ndp_top,rtl/$*.f,$(BUILD_DIR)/elab-$*/elab.log); then \
	  echo "elab $*: clean"; \
	else \
	  cat $(BUILD_DIR)/elab-$*/elab.log; echo "elab $*: FAILED"; exit 1; \
	fi

# MUTANTS
mutants:
	+@$(call timed,mutants,$(PYTHON) dv/mutants/run_mutants.py)

# FORMAL PROOFS
# Every dv/formal/*.sby runs at once under the jobserver (a bare make formal
# takes JOBS slots), each under a wall-time limit. A proof passes only when
# its solver ends with PASS. Each proof's line gives its kind and depth,
# read from its own file, and its wall time.
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_LIMIT  ?= 600

# SVA runs on the simulator of tools/: the start-up test that exercises the
# proofs' properties, and every reset of one clock edge in both builds.
SVA_RESET_TESTS := $(shell sed -n 's/^class \(ResetOneCycle[A-Za-z0-9]*Test\).*/\1/p' \
                     dv/tests/test_reset.py)
SVA_RUNS := small-$(SIM_CHECK_TEST) \
            $(foreach build,$(BUILDS),$(addprefix $(build)-test_reset.,$(SVA_RESET_TESTS)))

formal_kind = awk '/^mode /{mode=$$2} /^depth /{depth=$$2} /^abc pdr/{pdr=1} \
  END {if (depth == "") depth = 20; \
       if (mode == "bmc") print "bounded to depth " depth; \
       else if (mode == "cover") print "every cover reached within depth " depth; \
       else if (pdr) print "unbounded by PDR"; \
       else print "unbounded by k-induction, depth " depth}' $(1)

formal:
	+@$(call timed,formal,$(MAKE) --no-print-directory formal-report)

formal-report:
	+@$(MAKE) --no-print-directory -k $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS)) \
	  formal-proofs; status=$$?; \
	passed=$$(cat $(BUILD_DIR)/formal/*.line 2>/dev/null | grep -c ': PASS'); \
	known=$$(cat $(BUILD_DIR)/formal/*.line 2>/dev/null | grep -c ': KNOWN FAILURE'); \
	echo "---- formal proofs"; cat $(BUILD_DIR)/formal/*.line 2>/dev/null; \
	echo "$$passed passed, $$(( $(words $(FORMAL_PROOFS) $(SVA_RUNS)) - passed )) failed"; \
	[ $$status -eq 0 ] && [ $$(( passed + known )) -eq $(words $(FORMAL_PROOFS) $(SVA_RUNS)) ]

formal-proofs:
	@rm -rf $(BUILD_DIR)/formal
	@mkdir -p $(BUILD_DIR)/formal
	+@$(MAKE) --no-print-directory -k $(addprefix formal-run-,$(FORMAL_PROOFS)) formal-sva

# The same properties as concurrent SVA, on the simulator of tools/, with
# every bound checker, one top-level test per run (BUILD-MODULE.TEST).
formal-sva: $(addprefix formal-sva-,$(SVA_RUNS))

formal-sva-%:
	@start=$$(date +%s); mkdir -p $(BUILD_DIR)/formal; \
	build=$(firstword $(subst -, ,$*)); test=$(patsubst $(firstword $(subst -, ,$*))-%,%,$*); \
	$(call sim_check_run,$$build,$$test,$(BUILD_DIR)/formal/sva-$*) \
	  > $(BUILD_DIR)/formal/sva-$*.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ] && grep -q '^1 passed, 0 failed' $(BUILD_DIR)/formal/sva-$*.log; then result=PASS; \
	elif [ -n "$$($(call sva_known,$(BUILD_DIR)/formal/sva-$*.log))" ]; then \
	  result="KNOWN FAILURE ($$($(call sva_known,$(BUILD_DIR)/formal/sva-$*.log)))"; status=0; \
	else result=FAIL; status=1; fi; \
	echo "sva on $$build $$test: $$result, $$(( $$(date +%s) - start )) s" \
	  | tee $(BUILD_DIR)/formal/sva-$*.line; \
	exit $$status

# sva_known(log): the failed assertions of a run whose test passed and whose
# every failure is an assertion listed in dv/tests/known_sva_failures.txt
sva_known = awk 'NR == FNR { if ($$1 !~ /^\#/) known[$$1] = 1; next } \
  /^FAIL assertion / { if (!($$3 in known)) bad = 1; seen = seen " " $$3; next } \
  /^FAIL / { bad = 1 } /^PASS / { passed = 1 } \
  END { if (passed && seen != "" && !bad) print substr(seen, 2) }' \
  dv/tests/known_sva_failures.txt $(1)

formal-run-%:
	@start=$$(date +%s); \
	(cd dv/formal && timeout $(FORMAL_LIMIT) sby -f -d ../../$(BUILD_DIR)/formal/$* $*.sby) \
	  > $(BUILD_DIR)/formal/$*.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(BUILD_DIR)/formal/$*.log; then result=PASS; \
	elif [ $$status -eq 124 ]; then result="FAIL (time-out after $(FORMAL_LIMIT) s)"; status=1; \
	else result="FAIL ($$(grep -o 'DONE ([A-Z]*' $(BUILD_DIR)/formal/$*.log | tail -1 | cut -c7-))"; status=1; fi; \
	echo "$*: $$result, $$($(call formal_kind,dv/formal/$*.sby)), $$(( $$(date +%s) - start )) s" \
	  | tee $(BUILD_DIR)/formal/$*.line; \
	exit $$status

# SYNTHESIS (outside CI)
# Large build with RAM macros at 400 MHz; reports under build/synth/.
synth:
	@mkdir -p $(BUILD_DIR)/synth
	$(call synth_run,ndp_top,syn/ndp.sdc,$(BUILD_DIR)/synth,rtl/large.f syn/macros.f)
	@cat $(BUILD_DIR)/synth/units.txt

# LAYOUT (outside CI)
# Each unit is synthesized alone and laid out from syn/config.mk, then timed
# after routing at both corners and its routed netlist checked against the RTL.
# Two units run at once on four cores each. A subset is given as
# make pnr UNITS="ndp_tcp ndp_pbuf". The scan unit and the packet buffer are
# laid out from the small build (syn/README.rst gives the reason). The AXI
# arbiter, the only logic of ndp_top outside the units, is laid out alone too.
UNITS              ?= ndp_tcp ndp_pbuf ndp_regs ndp_parse ndp_act ndp_flow ndp_disp ndp_scan ndp_axi_arb
PNR_BUILD          ?= large
PNR_BUILD_ndp_scan ?= small
PNR_BUILD_ndp_pbuf ?= small
PNR_JOBS           ?= 2

pnr_build = $(or $(PNR_BUILD_$(1)),$(PNR_BUILD))
pnr_homes = $(foreach unit,$(UNITS),$(BUILD_DIR)/pnr/$(call pnr_build,$(unit))/$(unit))

pnr:
	+@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(UNITS)); \
	$(PYTHON) syn/pnr_report.py $(pnr_homes) | tee $(BUILD_DIR)/pnr/report.txt; \
	exit $${PIPESTATUS[0]}

pnr-unit-%:
	@mkdir -p $(BUILD_DIR)/pnr
	$(call pnr_run,$*,$(call pnr_build,$*),wrapper synth flow timing equivalence)

# Equivalence of the routed netlists of an earlier make pnr, checked again.
equivalence:
	+@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix equivalence-unit-,$(UNITS)); \
	$(PYTHON) syn/pnr_report.py $(pnr_homes)

equivalence-unit-%:
	$(call pnr_run,$*,$(call pnr_build,$*),equivalence)

# NETLIST SIMULATION (outside CI)
# The small build synthesized flat, then the start-up check from X on the RTL
# and on the netlist, and one top-level test on the netlist. The netlist is
# made again when a source of its file lists changes. Results under
# build/gate-sim/.
GATE_SIM_DIR     := $(BUILD_DIR)/gate-sim
GATE_SIM_LISTS   := rtl/$(GATE_SIM_BUILD).f syn/macros.f
GATE_SIM_SOURCES := $(shell grep -hv '^[+/-]' $(GATE_SIM_LISTS) 2>/dev/null)

gate-sim: $(GATE_SIM_DIR)/ndp_top.v
	@status=0; \
	$(call gate_rtl_run,$(GATE_SIM_BUILD),$(GATE_SIM_DIR)/rtl) || status=1; \
	$(call gate_sim_run,$(GATE_SIM_BUILD),$<,$(GATE_SIM_DIR)/runs,$(GATE_SIM_TESTS)) || status=1; \
	exit $$status

$(GATE_SIM_DIR)/ndp_top.v: $(GATE_SIM_LISTS) $(GATE_SIM_SOURCES) syn/ndp.sdc
	@mkdir -p $(GATE_SIM_DIR)
	@rm -f $@
	@if ! $(call gate_synth_run,ndp_top,syn/ndp.sdc,$@,$(GATE_SIM_LISTS)); then \
	  tail -20 $(GATE_SIM_DIR)/synth.log; echo "netlist synthesis FAILED"; rm -f $@; exit 1; \
	fi

# PROTOCOL MODELS (outside CI)
model:
	bash dv/model/murphi/run.sh

clean:
	rm -rf $(BUILD_DIR)
