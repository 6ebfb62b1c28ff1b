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

# Verilator's C++ builds go through ccache where it is installed. The cache
# sits in the build folder, so that it works without a home folder. Verilator
# precompiles its headers, which ccache takes only with these sloppiness keys.
export CCACHE_DIR        := $(abspath $(BUILD_DIR))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
ifeq ($(origin OBJCACHE),undefined)
export OBJCACHE          := $(if $(shell command -v ccache),ccache)
endif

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
# make test builds most of them at -O0, which compiled the regs testbench in a
# third of the time of -O1, because their runs take seconds. The units of
# UNIT_OPT_O1 keep -O1, because at -O0 the scl run took 137 s of CPU.
UNIT_OPT_O1    := scl
VERILATOR_BASE := --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique \
                  --build-jobs 2
VERILATOR_SIM  := $(VERILATOR_BASE) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"
# A unit's dv/unit/<unit>/verilate.f adds Verilator options of its own.
VERILATOR_UNIT  = $(VERILATOR_BASE) \
                  $(addprefix -f ,$(wildcard dv/unit/$(firstword $(subst -b, ,$*))/verilate.f)) \
                  -MAKEFLAGS "OPT_FAST=$(if $(filter $(UNIT_OPT_O1),$(firstword $(subst -b, ,$*))),-O1,-O0) OPT_SLOW=-O0"
SIM_ARGS      := +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: all lint test elab venv synth mutants clean unit-tests unit-results model-test harness-test \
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

# Each testbench is built once, with the line and cover-point instrumentation
# of make coverage and the bind modules of dv/cover, and each run leaves its
# coverage file. make coverage then only merges, after make test in the same
# tree. A failed build is recorded rather than fatal, so that the other
# testbenches still run.
COVER_BINDS  := $(sort $(wildcard dv/cover/shm_cov_*.sv))
COVER_FLAGS  := --coverage-line --coverage-user
COVER_DATA   := $(BUILD_DIR)/cover/data
UNIT_DEPS    := $(wildcard rtl/*/*.sv rtl/*/*.f dv/unit/*/* dv/tests/cases/* dv/model/*.cpp dv/model/*.h) \
                $(COVER_BINDS)

$(BUILD_DIR)/unit/%/build.status: $(UNIT_DEPS)
	@mkdir -p $(@D)
	@unit=$(firstword $(subst -b, ,$*)); build=$(lastword $(subst -b, ,$*)); \
	if $(VERILATOR) $(VERILATOR_UNIT) $(COVER_FLAGS) -f dv/unit/$$unit/tb.f $(COVER_BINDS) \
	     --top tb_$$unit -GBUILD=$$build --Mdir $(@D) > $(@D)/build.log 2>&1; then \
	  echo built > $@; \
	else \
	  echo failed > $@; echo "$* does not build, see $(@D)/build.log"; \
	fi

# A unit test passes when it builds, exits with 0 and prints a line PASS.
# Tests named in $(KNOWN_FAILING) run and are reported, but do not fail.
# A run is repeated only when its build, the seed or the time limit changed.
$(BUILD_DIR)/unit/%.result $(COVER_DATA)/unit/%.dat: $(BUILD_DIR)/unit/%/build.status \
                                                       $(BUILD_DIR)/unit/run.settings
	@mkdir -p $(COVER_DATA)/unit
	@unit=$(firstword $(subst -b, ,$*)); dir=$(BUILD_DIR)/unit/$*; \
	dat=$(COVER_DATA)/unit/$*.dat; rm -f $$dat; \
	if ! grep -qx built $$dir/build.status; then \
	  result="FAIL (build, see $$dir/build.log)"; \
	elif ! timeout $(UNIT_TIMEOUT) $$dir/Vtb_$$unit $(SIM_ARGS) +verilator+coverage+file+$$dat \
	     > $$dir/run.log 2>&1; then \
	  result="FAIL (exit status, see $$dir/run.log)"; \
	elif ! grep -qx 'PASS' $$dir/run.log || grep -q '^FAIL' $$dir/run.log; then \
	  result="FAIL (no PASS line, see $$dir/run.log)"; \
	else \
	  result=PASS; \
	fi; \
	echo "$$result" > $(BUILD_DIR)/unit/$*.result; \
	echo "$* $$result"

# Rewritten only when a setting changes, so that make sees the change by time.
$(BUILD_DIR)/unit/run.settings: FORCE
	@mkdir -p $(@D)
	@echo "$(SIM_ARGS) $(UNIT_TIMEOUT)" | cmp -s - $@ || echo "$(SIM_ARGS) $(UNIT_TIMEOUT)" > $@

.SECONDARY: $(foreach test,$(UNIT_TESTS),$(BUILD_DIR)/unit/$(test)/build.status \
              $(BUILD_DIR)/unit/$(test).result $(COVER_DATA)/unit/$(test).dat)

# The longest builds start first, so that none of them is left to the end.
UNIT_FIRST := regs types scl search sclsmoke
UNIT_ORDER := $(foreach unit,$(UNIT_FIRST),$(filter $(unit)-b%,$(UNIT_TESTS))) \
              $(filter-out $(foreach unit,$(UNIT_FIRST),$(unit)-b%),$(UNIT_TESTS))

# The unit testbenches build in a make of their own that shares the job slots.
# In one make, the slots would go to every unit build in turn before the
# harness runs start, even when the harness builds ended long before.
UNIT_RESULTS := $(addprefix $(BUILD_DIR)/unit/,$(addsuffix .result,$(UNIT_ORDER)))

unit-results: $(UNIT_RESULTS)

unit-tests:
	@test -n "$(UNIT_TESTS)" || { echo "test: no unit testbench found"; exit 1; }
	@$(MAKE) --no-print-directory unit-results
	@failed=0; \
	echo "unit test summary (seed $(SEED))"; \
	for test in $(UNIT_TESTS); do \
	  result=$$(cat $(BUILD_DIR)/unit/$$test.result); \
	  unit=$${test%-b*}; \
	  known=$$(bash $(KNOWN_JUDGE) $(KNOWN_FAILING) $(SEED) $$test $$unit); \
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
