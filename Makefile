# Build, lint and test targets of the block.

BUILDS    := large small
BUILD_DIR := build
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang

include tools/tools.mk

.PHONY: all ci lint test elab synth model mutants clean

all: ci

ci: lint test elab mutants

# LINT
# Verilator -Wall and slang on each shipped build, design and checkers.
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall --assert --top-module ndp_top -f rtl/$*.f -f rtl/chk.f
	$(SLANG) --top ndp_top -f rtl/$*.f -f rtl/chk.f

# TESTS
test:
	$(PYTHON) dv/run.py --all

# SYNTHESIS ELABORATION
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab-$*
	@if $(call elab_run,ndp_top,rtl/$*.f,$(BUILD_DIR)/elab-$*/elab.log); then \
	  echo "elab $*: clean"; \
	else \
	  cat $(BUILD_DIR)/elab-$*/elab.log; echo "elab $*: FAILED"; exit 1; \
	fi

# SYNTHESIS (outside CI)
# Large build with RAM macros at 400 MHz; reports under build/synth/.
synth:
	@mkdir -p $(BUILD_DIR)/synth
	$(call synth_run,ndp_top,syn/ndp_top.sdc,$(BUILD_DIR)/synth,rtl/large.f syn/macros.f)
	@cat $(BUILD_DIR)/synth/units.txt

# PROTOCOL MODELS (outside CI)
model:
	bash dv/model/murphi/run.sh

# MUTANTS
mutants:
	$(PYTHON) dv/mutants/run_mutants.py

clean:
	rm -rf $(BUILD_DIR)
