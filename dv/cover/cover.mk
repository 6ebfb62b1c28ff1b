# =============================================================================
# cover.mk
# Line, branch and cover-point coverage of the RTL
# =============================================================================

COVER_DIR        := dv/cover
COVER_OUT        := $(BUILD_DIR)/cover
COVER_EXCLUSIONS := $(COVER_DIR)/exclusions
COVER_REPORT     := $(COVER_DIR)/cover_report.py
COVER_MIN        ?= 90

COVER_UNIT_DATS  := $(addprefix $(COVER_DATA)/unit/,$(addsuffix .dat,$(UNIT_TESTS)))
COVER_UNIT_ORDER := $(addprefix $(COVER_DATA)/unit/,$(addsuffix .dat,$(UNIT_ORDER)))
COVER_HARNESS    := $(HARNESS_TESTS) $(HARNESS_PERF)
COVER_HARNESS_DATS := $(foreach build,$(HARNESS_BUILDS),\
                        $(foreach test,$(COVER_HARNESS),$(COVER_DATA)/harness/$(build)_$(test).dat))

.PHONY: coverage cover-units cover-unit-data cover-harness

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# The instrumented builds and runs are those of make test, which leave their
# coverage files in $(COVER_DATA). Only what is missing or out of date is built
# and run here. A test that fails or crashes fails this target unless
# $(KNOWN_FAILING) excuses it as in make test, whose harness summary this
# target reads. A listed test must still write its coverage file.
# As in make test, the unit runs go through a make of their own. With test
# among the goals they wait for it and find its runs up to date.
cover-unit-data: $(COVER_UNIT_ORDER)

cover-units: $(if $(filter test,$(MAKECMDGOALS)),| unit-tests)
	@$(MAKE) --no-print-directory cover-unit-data
	@failed=0; \
	for test in $(UNIT_TESTS); do \
	  unit=$${test%-b*}; dat=$(COVER_DATA)/unit/$$test.dat; \
	  result=$$(cat $(BUILD_DIR)/unit/$$test.result); \
	  known=$$(bash $(KNOWN_JUDGE) $(KNOWN_FAILING) $(SEED) $$test $$unit); \
	  if [ "$$result" = PASS ]; then echo "coverage: unit $$test PASS"; \
	  elif [ -n "$$known" ]; then echo "coverage: unit $$test KNOWN-FAIL, $$result"; \
	  else echo "coverage: unit $$test $$result"; failed=$$((failed + 1)); fi; \
	  test -s $$dat || { echo "coverage: $$test wrote no coverage file"; failed=$$((failed + 1)); }; \
	done; \
	if [ $$failed -ne 0 ]; then echo "coverage: $$failed unit test problem(s)"; exit 1; fi

cover-harness: $(HARNESS_SUMMARY)
	@grep -E '^(FAIL|KNOWN-FAIL) ' $(HARNESS_SUMMARY) | sed 's/^/coverage: harness /'; \
	tail -2 $(HARNESS_SUMMARY)
	@test "$$(cat $(HARNESS_SUMMARY).status)" = 0 \
	  || { echo "coverage: harness tests failed, see $(HARNESS_SUMMARY)"; exit 1; }

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------

# A coverage file that is missing fails the report.
coverage: cover-harness cover-units
	@test -f $(COVER_REPORT) || { echo "coverage: $(COVER_REPORT) is missing"; exit 1; }
	@mkdir -p $(COVER_OUT)
	$(PYTHON) $(COVER_REPORT) --min $(COVER_MIN) --exclusions $(COVER_EXCLUSIONS) \
	  --binds "$(COVER_BINDS)" --uncovered $(COVER_OUT)/uncovered.txt \
	  $(COVER_UNIT_DATS) $(COVER_HARNESS_DATS)
