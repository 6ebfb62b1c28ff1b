# =============================================================================
# regress.mk
# Unit and top-level tests over many seeds
# =============================================================================

REGRESS_SEEDS   ?= $(shell seq 2 21)
REGRESS_DIR     := $(BUILD_DIR)/regress
REGRESS_UNITS   ?= $(UNIT_TESTS)
REGRESS_HARNESS ?= $(HARNESS_TESTS)
REGRESS_TIMEOUT ?= 1800

# Seed first, so that an interrupted run leaves whole seeds behind.
REGRESS_RESULTS := $(foreach seed,$(REGRESS_SEEDS), \
                     $(foreach test,$(REGRESS_UNITS),$(REGRESS_DIR)/unit/$(test)/seed$(seed).result) \
                     $(foreach build,$(HARNESS_BUILDS), \
                       $(foreach test,$(REGRESS_HARNESS), \
                         $(REGRESS_DIR)/harness/$(build)/$(test)/seed$(seed).result)))

# Sustained-rate tests on a few seeds besides seed 1, for the spread of the busy figure
REGRESS_PERF         ?= perf_busy perf_busy_lat150 perf_busy_fast perf_busy_fast_lat150 \
                        perf_busy_real perf_busy_real_lat150
REGRESS_PERF_SEEDS   ?= $(REGRESS_SEEDS)
REGRESS_PERF_RESULTS := $(foreach seed,$(REGRESS_PERF_SEEDS), \
                          $(foreach build,$(HARNESS_BUILDS), \
                            $(foreach test,$(REGRESS_PERF), \
                              $(REGRESS_DIR)/harness/$(build)/$(test)/seed$(seed).result)))

# Seeds that failed here and run in make test on their own seed until they pass,
# as unit/<unit>-b<build>/seed<N> or harness/<build>/<test>/seed<N>
REGRESS_PINNED  := harness/large/enable_clear/seed11 harness/small/enable_clear/seed18 \
                   harness/large/perf_busy/seed6 harness/large/perf_busy_lat150/seed6 \
                   unit/search-b0/seed14 \
                   $(foreach build,large small,harness/$(build)/window_deep/seed10 \
                     harness/$(build)/ee_limit_edge/seed18) \
                   $(foreach build,large small,$(foreach seed,3 5 11 14 16, \
                     harness/$(build)/uci_queue/seed$(seed)))
REGRESS_PINNED_RESULTS := $(addprefix $(REGRESS_DIR)/,$(addsuffix .result,$(REGRESS_PINNED)))

REGRESS_HARNESS_BIN := $(foreach build,$(HARNESS_BUILDS),$(HARNESS_OUT)/$(build)/shm_harness) \
                       $(HARNESS_VECTORS)/dci_al8_al16.txt $(HARNESS_VECTORS)/pbch_frames.txt

.PHONY: regress pinned-seeds

ifneq ($(strip $(REGRESS_PINNED)),)
test: pinned-seeds
endif

# -----------------------------------------------------------------------------
# Unit testbenches: built once, run once per seed
# -----------------------------------------------------------------------------

$(REGRESS_DIR)/unit/%/build.ok: $(wildcard rtl/*/*.sv rtl/*/*.f dv/unit/*/*)
	@mkdir -p $(@D)
	@unit=$(firstword $(subst -b, ,$*)); build=$(lastword $(subst -b, ,$*)); \
	$(VERILATOR) $(VERILATOR_SIM) -f dv/unit/$$unit/tb.f --top tb_$$unit -GBUILD=$$build \
	  --Mdir $(@D) > $(@D)/build.log 2>&1 || { echo "regress: $* does not build, see $(@D)/build.log"; exit 1; }
	@touch $@

# each unit run waits for its own binary only
$(foreach result,$(filter $(REGRESS_DIR)/unit/%,$(REGRESS_RESULTS) $(REGRESS_PINNED_RESULTS)), \
  $(eval $(result): $(dir $(result))build.ok))

# Same rule as make test: exit 0, a line PASS and no line starting with FAIL.
$(REGRESS_DIR)/unit/%.result: FORCE
	@test=$(patsubst %/,%,$(dir $*)); seed=$(subst seed,,$(notdir $*)); unit=$${test%-b*}; \
	log=$(REGRESS_DIR)/unit/$*.log; \
	if ! timeout $(UNIT_TIMEOUT) $(REGRESS_DIR)/unit/$$test/Vtb_$$unit +verilator+rand+reset+2 \
	     +verilator+seed+$$seed > $$log 2>&1; then \
	  result="FAIL (exit status or time-out, see $$log)"; \
	elif ! grep -qx 'PASS' $$log || grep -q '^FAIL' $$log; then \
	  result="FAIL (no PASS line, see $$log)"; \
	else \
	  result=PASS; \
	fi; \
	echo "$$result" > $@; echo "regress: $$test seed $$seed $$result"

# -----------------------------------------------------------------------------
# Top-level tests: each build, test and seed on its own
# -----------------------------------------------------------------------------

$(REGRESS_DIR)/harness/%.result: $(REGRESS_HARNESS_BIN) FORCE
	@mkdir -p $(@D)
	@set -- $(subst /, ,$*); build=$$1; test=$$2; seed=$${3#seed}; log=$(REGRESS_DIR)/harness/$*.log; \
	timeout $(REGRESS_TIMEOUT) $(HARNESS_OUT)/$$build/shm_harness --test $$test --seed $$seed \
	  --vectors $(HARNESS_VECTORS) +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; rc=$$?; \
	result=$$(bash $(KNOWN_JUDGE) $(KNOWN_FAILING) $$seed $$test $$test:$$build $$log $$rc); \
	case $$result in PASS|KNOWN*) ;; *) result="$${result:-FAIL (not judged)}, see $$log";; esac; \
	echo "$$result" > $@; echo "regress: $$build $$test seed $$seed $$result"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

# A unit run is known when dv/known_failing.txt names it alone, for one build
# (<unit>-b<build>) or for its seed (<name>@<seeds>). A top-level run is
# judged by $(KNOWN_JUDGE) when it ends, and its result already says KNOWN.
# A known failure is reported, but does not fail the target.
define regress_summary
	@passed=0; known=0; failed=0; \
	for result in $(1); do \
	  set -- $$(echo $${result#$(REGRESS_DIR)/} | tr / ' '); \
	  verdict=$$(cat $$result); \
	  if [ "$$1" = unit ] && [ "$$verdict" != PASS ] && seed=$${3%.result} && \
	     bash $(KNOWN_JUDGE) $(KNOWN_FAILING) $${seed#seed} $$2 $${2%-b*} > /dev/null; then \
	    verdict="KNOWN $$verdict"; \
	  fi; \
	  case $$verdict in \
	    PASS) passed=$$((passed + 1));; \
	    KNOWN*) known=$$((known + 1)); echo "  KNOWN $$1 $$2 $$3 $${4:-} $${verdict#KNOWN }";; \
	    *) failed=$$((failed + 1)); echo "  FAIL  $$1 $$2 $$3 $${4:-} $$verdict";; \
	  esac; \
	done; \
	echo "$(2): $$passed passed, $$known known failures, $$failed failed"; \
	[ $$failed = 0 ]
endef

# Lowest engine busy figure of each busy test and build over its seeds and set
# orders, and the number of figures below the sustained-rate target. A figure
# is printed to one decimal, so one the test judged a miss counts as below
# even where it prints as 92.0.
define regress_busy
for build in $(HARNESS_BUILDS); do for test in $(REGRESS_PERF); do \
  logs=$$(ls $(foreach seed,$(REGRESS_PERF_SEEDS),$(REGRESS_DIR)/harness/$$build/$$test/seed$(seed).log) 2>/dev/null); \
  awk -v test=$$test -v build=$$build ' \
    /FIGURE engine busy/ && !/, idle / { \
      for (i = 2; i <= NF; i++) if ($$i == "target") value = $$(i - 1) + 0; \
      if (!count || value < lowest) { lowest = value; where = FILENAME; sub(/.*\//, "", where); sub(/\.log$$/, "", where) } \
      if (value < 92 || $$NF == "MISS") below++; \
      count++ } \
    END { if (count) printf "regress: lowest engine busy fraction, %s %s: %.1f%% (%s, %d figures, %d below 92%%)\n", \
                            test, build, lowest, where, count, below; \
          else printf "regress: no engine busy figure for %s %s\n", test, build }' $$logs /dev/null; \
done; done
endef

# The busy figures follow the summary, whose exit status the target keeps.
regress: $(REGRESS_RESULTS) $(REGRESS_PERF_RESULTS)
	$(call regress_summary,$(REGRESS_RESULTS) $(REGRESS_PERF_RESULTS),regress on seeds $(firstword $(REGRESS_SEEDS)) to $(lastword $(REGRESS_SEEDS))); \
	status=$$?; $(regress_busy); exit $$status

pinned-seeds: $(REGRESS_PINNED_RESULTS)
	$(call regress_summary,$(REGRESS_PINNED_RESULTS),fixed-seed runs from the regression)
