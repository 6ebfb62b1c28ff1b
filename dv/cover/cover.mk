# =============================================================================
# cover.mk
# Line, branch and cover-point coverage of the RTL
# =============================================================================

COVER_DIR        := dv/cover
COVER_OUT        := $(BUILD_DIR)/cover
COVER_DATA       := $(COVER_OUT)/data
COVER_JOBS       ?= $(shell nproc)
COVER_BINDS      := $(sort $(wildcard $(COVER_DIR)/shm_cov_*.sv))
COVER_EXCLUSIONS := $(COVER_DIR)/exclusions
COVER_REPORT     := $(COVER_DIR)/cover_report.py
COVER_FLAGS      := --coverage-line --coverage-user
COVER_MIN        ?= 90

COVER_UNIT_DEPS  := $(wildcard rtl/*/*.sv rtl/*/*.f dv/unit/*/* dv/model/*.cpp dv/model/*.h) \
                    $(COVER_BINDS)
COVER_UNIT_DATS  := $(addprefix $(COVER_DATA)/unit/,$(addsuffix .dat,$(UNIT_TESTS)))
COVER_UNIT_ORDER := $(addprefix $(COVER_DATA)/unit/,$(addsuffix .dat,$(UNIT_ORDER)))
COVER_HARNESS    := $(HARNESS_TESTS) $(HARNESS_PERF)
COVER_HARNESS_DATS := $(foreach build,$(HARNESS_BUILDS),\
                        $(foreach test,$(COVER_HARNESS),$(COVER_DATA)/harness/$(build)_$(test).dat))

.PHONY: coverage cover-units cover-harness

# -----------------------------------------------------------------------------
# Unit testbenches, both builds
# -----------------------------------------------------------------------------

# A test that fails or crashes here fails this target unless $(KNOWN_FAILING)
# lists it, by the same names as make test. A listed test must still write its
# coverage file.
$(COVER_OUT)/unit/%/build.ok: $(COVER_UNIT_DEPS)
	@mkdir -p $(@D)
	@rm -f $@
	@unit=$(firstword $(subst -b, ,$*)); build=$(lastword $(subst -b, ,$*)); \
	$(VERILATOR) $(VERILATOR_SIM) $(COVER_FLAGS) -f dv/unit/$$unit/tb.f $(COVER_BINDS) \
	  --top tb_$$unit -GBUILD=$$build --Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -20 $(@D)/build.log; echo "coverage: $* does not build"; exit 1; }
	@touch $@

$(COVER_DATA)/unit/%.dat: $(COVER_OUT)/unit/%/build.ok
	@mkdir -p $(@D)
	@rm -f $@
	@unit=$(firstword $(subst -b, ,$*)); dir=$(COVER_OUT)/unit/$*; status=0; \
	timeout $(UNIT_TIMEOUT) $$dir/Vtb_$$unit $(SIM_ARGS) +verilator+coverage+file+$@ \
	  > $$dir/run.log 2>&1 || status=$$?; \
	known=$$(grep -v '^#' $(KNOWN_FAILING) | awk -v t=$* -v u=$$unit '$$1 == t || $$1 == u' | head -n 1); \
	if [ $$status -eq 0 ] && grep -qx 'PASS' $$dir/run.log && ! grep -q '^FAIL' $$dir/run.log; then \
	  echo "coverage: unit $* PASS"; \
	elif [ -n "$$known" ]; then \
	  echo "coverage: unit $* KNOWN-FAIL (exit status $$status), see $$dir/run.log"; \
	else \
	  echo "coverage: unit $* FAIL (exit status $$status), see $$dir/run.log"; rm -f $@; exit 1; \
	fi; \
	test -s $@ || { echo "coverage: $* wrote no coverage file"; exit 1; }

# The build stamps are kept, so that an unchanged testbench is not rebuilt.
.SECONDARY: $(foreach test,$(UNIT_TESTS),$(COVER_OUT)/unit/$(test)/build.ok)

cover-units: $(COVER_UNIT_ORDER)

# -----------------------------------------------------------------------------
# Top-level harness, both builds
# -----------------------------------------------------------------------------

$(eval $(call HARNESS_BUILD_RULE,cov/large,0,$(COVER_FLAGS),$(COVER_BINDS)))
$(eval $(call HARNESS_BUILD_RULE,cov/small,1,$(COVER_FLAGS),$(COVER_BINDS)))
$(HARNESS_OUT)/cov/large/shm_harness $(HARNESS_OUT)/cov/small/shm_harness: $(COVER_BINDS)

# The test lists live in harness.mk, so a change there reruns the tests. A
# failing test fails this target unless $(HARNESS_KNOWN) lists it.
$(COVER_OUT)/harness.ok: $(foreach build,$(HARNESS_BUILDS),$(HARNESS_OUT)/cov/$(build)/shm_harness) \
                         $(HARNESS_VECTORS)/dci_al8_al16.txt $(HARNESS_VECTORS)/pbch_frames.txt \
                         $(HARNESS_DIR)/harness.mk
	@rm -f $@ $(COVER_DATA)/harness/*.dat
	@status=0; \
	bash $(HARNESS_DIR)/shm_run.sh $(HARNESS_OUT)/cov "$(HARNESS_BUILDS)" "$(COVER_HARNESS)" \
	  $(HARNESS_SEED) $(COVER_JOBS) $(HARNESS_KNOWN) $(HARNESS_VECTORS) $(COVER_DATA)/harness \
	  > $(COVER_OUT)/harness.log 2>&1 || status=$$?; \
	grep -E '^(FAIL|KNOWN-FAIL) ' $(COVER_OUT)/harness.log | sed 's/^/coverage: harness /'; \
	tail -2 $(COVER_OUT)/harness.log; \
	if [ $$status -ne 0 ]; then echo "coverage: harness tests failed, see $(COVER_OUT)/harness.log"; exit 1; fi
	@touch $@

cover-harness: $(COVER_OUT)/harness.ok

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------

# The harness goes first and the units in the order of make test, so that the
# longest builds start first.
coverage: $(COVER_OUT)/harness.ok $(COVER_UNIT_ORDER)
	@test -f $(COVER_REPORT) || { echo "coverage: $(COVER_REPORT) is missing"; exit 1; }
	$(PYTHON) $(COVER_REPORT) --min $(COVER_MIN) --exclusions $(COVER_EXCLUSIONS) \
	  --binds "$(COVER_BINDS)" --uncovered $(COVER_OUT)/uncovered.txt \
	  $(COVER_UNIT_DATS) $(COVER_HARNESS_DATS)
