# =============================================================================
# Makefile
# Lint, tests, elaboration and synthesis of Shumen-SCL
# =============================================================================

SHELL        := bash
.SHELLFLAGS  := -o pipefail -c
.DEFAULT_GOAL := all

BUILD_DIR    ?= build
BUILDS       := 0 1
SEED         ?= 1
UNIT_TIMEOUT ?= 600
VERILATOR    ?= verilator
SLANG        ?= slang
PYTHON       ?= python3
VENV         := build/venv

include tools/tools.mk

# =============================================================================
# Sources
# =============================================================================

LINT_FILES   := syn/syn.f
LINT_TOP     := shm_syn_top
WAIVERS      := dv/lint/shm_waivers.vlt
KNOWN_FAILING := dv/known_failing.txt

UNITS        := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
UNIT_TESTS   := $(foreach unit,$(UNITS),$(foreach build,$(BUILDS),$(unit)-b$(build)))

# -O1 builds the testbenches in about two thirds of the time of the default -Os.
VERILATOR_SIM := --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique \
                 --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"
SIM_ARGS      := +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: all lint test elab venv synth mutants clean unit-tests model-test harness-test \
        header-check sim-test vectors FORCE

all: lint test elab

# =============================================================================
# Lint
# =============================================================================

LINT_STAMPS := $(foreach build,$(BUILDS),$(BUILD_DIR)/lint/verilator-b$(build).ok \
                                         $(BUILD_DIR)/lint/slang-b$(build).ok)

lint: $(LINT_STAMPS)
	@echo "lint: clean on builds $(BUILDS)"

$(BUILD_DIR)/lint/verilator-b%.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@echo "lint: Verilator -Wall, build $*"
	@$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(LINT_FILES) --top-module $(LINT_TOP) \
	  -GBUILD=$* > $(@D)/verilator-b$*.log 2>&1 \
	  || { cat $(@D)/verilator-b$*.log; echo "lint: Verilator failed on build $*"; exit 1; }
	@touch $@

$(BUILD_DIR)/lint/slang-b%.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@echo "lint: slang, build $*"
	@$(SLANG) -q -f $(LINT_FILES) --top $(LINT_TOP) -G BUILD=$* \
	  > $(@D)/slang-b$*.log 2>&1 \
	  && ! grep -q 'warning:' $(@D)/slang-b$*.log \
	  || { cat $(@D)/slang-b$*.log; echo "lint: slang failed on build $*"; exit 1; }
	@touch $@

# The unit testbenches get the same -Wall check. Their waivers sit in the
# testbench files, each with its reason.
LINT_TB_UNITS := common cons dma enc encout regs rrec scl sclsmoke search store types
LINT_TB_STAMPS := $(foreach unit,$(LINT_TB_UNITS),$(foreach build,$(BUILDS),\
                    $(BUILD_DIR)/lint/tb-$(unit)-b$(build).ok))

lint: $(LINT_TB_STAMPS)

$(BUILD_DIR)/lint/tb-%.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@unit=$(firstword $(subst -b, ,$*)); build=$(lastword $(subst -b, ,$*)); \
	echo "lint: Verilator -Wall, testbench $$unit, build $$build"; \
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f dv/unit/$$unit/tb.f --top-module tb_$$unit \
	  -GBUILD=$$build > $(@D)/tb-$*.log 2>&1 \
	  || { cat $(@D)/tb-$*.log; echo "lint: Verilator failed on testbench $$unit, build $$build"; exit 1; }
	@touch $@

# =============================================================================
# Tests
# =============================================================================

# A unit test passes when it builds, exits with 0 and prints a line PASS.
# Tests named in $(KNOWN_FAILING) run and are reported, but do not fail.
$(BUILD_DIR)/unit/%.result: FORCE
	@mkdir -p $(BUILD_DIR)/unit/$*
	@unit=$(firstword $(subst -b, ,$*)); build=$(lastword $(subst -b, ,$*)); \
	dir=$(BUILD_DIR)/unit/$*; \
	if ! $(VERILATOR) $(VERILATOR_SIM) -f dv/unit/$$unit/tb.f --top tb_$$unit -GBUILD=$$build \
	     --Mdir $$dir > $$dir/build.log 2>&1; then \
	  result="FAIL (build, see $$dir/build.log)"; \
	elif ! timeout $(UNIT_TIMEOUT) $$dir/Vtb_$$unit $(SIM_ARGS) > $$dir/run.log 2>&1; then \
	  result="FAIL (exit status, see $$dir/run.log)"; \
	elif ! grep -qx 'PASS' $$dir/run.log || grep -q '^FAIL' $$dir/run.log; then \
	  result="FAIL (no PASS line, see $$dir/run.log)"; \
	else \
	  result=PASS; \
	fi; \
	echo "$$result" > $@; \
	echo "$* $$result"

# The longest builds start first, so that none of them is left to the end.
UNIT_FIRST := regs types scl search sclsmoke
UNIT_ORDER := $(foreach unit,$(UNIT_FIRST),$(filter $(unit)-b%,$(UNIT_TESTS))) \
              $(filter-out $(foreach unit,$(UNIT_FIRST),$(unit)-b%),$(UNIT_TESTS))

unit-tests: $(addprefix $(BUILD_DIR)/unit/,$(addsuffix .result,$(UNIT_ORDER)))
	@test -n "$(UNIT_TESTS)" || { echo "test: no unit testbench found"; exit 1; }
	@failed=0; \
	echo "unit test summary (seed $(SEED))"; \
	for test in $(UNIT_TESTS); do \
	  result=$$(cat $(BUILD_DIR)/unit/$$test.result); \
	  unit=$${test%-b*}; \
	  known=$$(grep -v '^#' $(KNOWN_FAILING) | awk -v t=$$test -v u=$$unit '$$1 == t || $$1 == u' | head -n 1); \
	  case "$$result" in \
	    PASS) echo "  PASS  $$test";; \
	    *) if [ -n "$$known" ]; then echo "  KNOWN $$test: $$result ($$known)"; \
	       else echo "  FAIL  $$test: $$result"; failed=$$((failed + 1)); fi;; \
	  esac; \
	done; \
	if [ $$failed -ne 0 ]; then echo "test: $$failed unit test(s) failed"; exit 1; fi

header-check:
	@test -f dv/unit/regs/header_check.py || { echo "test: dv/unit/regs/header_check.py is missing"; exit 1; }
	$(PYTHON) dv/unit/regs/header_check.py

# The four parts run side by side under make -j, the harness first because
# its builds and runs take longest.
test: harness-test unit-tests header-check model-test
	@echo "test: all passed"

# The model and harness bring their own rules; a missing one fails the run.
-include dv/model/model.mk
-include dv/harness/harness.mk

# Coverage, formal proofs, seed regression and layout keep their rules beside
# their inputs.
-include dv/cover/cover.mk
-include dv/formal/formal.mk
-include dv/regress.mk
-include syn/pnr.mk

# vectors that the tests and the coverage runs share
vectors: $(addprefix $(BUILD_DIR)/vectors/,dci_al8_al16.txt uci_stages.txt pbch_frames.txt)

ifeq ($(wildcard dv/model/model.mk),)
model-test:
	@echo "test: dv/model/model.mk is missing, model-test cannot run"; exit 1
endif

ifeq ($(wildcard dv/cover/cover.mk),)
coverage:
	@echo "coverage: dv/cover/cover.mk is missing, coverage cannot run"; exit 1
endif

ifeq ($(wildcard dv/formal/formal.mk),)
formal:
	@echo "formal: dv/formal/formal.mk is missing, formal cannot run"; exit 1
endif

ifeq ($(wildcard dv/harness/harness.mk),)
harness-test:
	@echo "test: dv/harness/harness.mk is missing, harness-test cannot run"; exit 1
endif

# The unit testbenches once more on the four-state event-driven simulator,
# outside CI. Same PASS rule as above.
SIM_TESTS := $(addprefix $(BUILD_DIR)/sim/,$(addsuffix .result,$(UNIT_TESTS)))

sim-test: $(SIM_TESTS)
	@! grep -L '^PASS' $(SIM_TESTS) | grep -q . || { grep -L '^PASS' $(SIM_TESTS); exit 1; }
	@echo "sim-test: all passed"

$(BUILD_DIR)/sim/%.result: FORCE
	@mkdir -p $(@D)
	@unit=$(firstword $(subst -b, ,$*)); build=$(lastword $(subst -b, ,$*)); \
	if $(call sim_run,tb_$$unit,dv/unit/$$unit/tb.f,$$build,$(SEED),$(@D)/$*.log) \
	   && grep -qx 'PASS' $(@D)/$*.log && ! grep -q '^FAIL' $(@D)/$*.log; then \
	  result=PASS; else result="FAIL (see $(@D)/$*.log)"; fi; \
	echo "$$result" > $@; echo "$* $$result"

# =============================================================================
# Elaboration check
# =============================================================================

ELAB_STAMPS := $(foreach build,$(BUILDS),$(BUILD_DIR)/elab/b$(build).ok)

elab: $(ELAB_STAMPS)
	@echo "elab: no latch, loop, undriven or multiply driven net on builds $(BUILDS)"

$(BUILD_DIR)/elab/b%.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@echo "elab: build $*"
	@$(call elab_check,$(LINT_TOP),$*,$(LINT_FILES),$(@D)/b$*.log) \
	  || { cat $(@D)/b$*.log; echo "elab: failed on build $*"; exit 1; }
	@touch $@

# =============================================================================
# Python environment
# =============================================================================

venv: $(VENV)/.done

$(VENV)/.done: dv/py/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet -r dv/py/requirements.txt
	@touch $@

# =============================================================================
# Synthesis (full size, not part of CI)
# =============================================================================

synth: $(foreach build,$(BUILDS),synth-b$(build))

synth-b%: FORCE
	$(call synth_run,$(LINT_TOP),$*,$(LINT_FILES),$(BUILD_DIR)/synth/b$*)

# =============================================================================
# Mutants
# =============================================================================

# MUTANT_JOBS runs at a time, or one for each core
mutants:
	BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) bash dv/mutants/run.sh $(if $(MUTANT_JOBS),-j $(MUTANT_JOBS))

# =============================================================================
# Housekeeping
# =============================================================================

clean:
	rm -rf $(BUILD_DIR)

FORCE:
