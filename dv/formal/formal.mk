# =============================================================================
# formal.mk
# SymbiYosys proofs and their assertions in simulation
# =============================================================================

SBY          ?= sby
FORMAL_DIR   := $(BUILD_DIR)/formal
# wall-clock limit of one proof in seconds, a proof that reaches it fails
FORMAL_LIMIT ?= 900
# solver processes of one proof, so that make -j alone sets the load
FORMAL_SBY_JOBS ?= 1

# A proof runs dv/formal/shm_fv_<proof>.sby on the harness shm_fv_<proof>.sv,
# or on the harness that FV_HARNESS_<proof> names, with the RTL of the file
# lists in FV_LISTS_<proof>.
FORMAL_PROOFS := llr ring progress window dma move
FV_LISTS_llr      := rtl/pkg/pkg.f rtl/common/common.f rtl/scl/scl.f
FV_LISTS_ring     := rtl/pkg/pkg.f rtl/common/common.f rtl/regs/regs.f
FV_LISTS_progress := $(FV_LISTS_ring)
FV_HARNESS_progress := ring
FV_LISTS_window := rtl/pkg/pkg.f rtl/common/common.f rtl/search/search.f
FV_LISTS_dma    := rtl/pkg/pkg.f rtl/common/common.f rtl/dma/dma.f
FV_LISTS_move   := $(FV_LISTS_window)

# unit testbenches that run the same properties as concurrent assertions
FORMAL_SIM_UNITS := scl regs search dma
FORMAL_SIM_TESTS := $(foreach unit,$(FORMAL_SIM_UNITS),$(foreach build,$(BUILDS),$(unit)-b$(build)))

.PHONY: formal formal-proofs formal-sim formal-tools

formal: formal-proofs formal-sim
	@echo "formal: every proof task passed or is a known issue, and every simulation run passed"

formal-tools:
	@for tool in $(SBY) yosys yices-smt2 bitwuzla yosys-abc; do \
	  command -v $$tool > /dev/null || { echo "formal: $$tool not found"; exit 1; }; \
	done

# =============================================================================
# Proofs
# =============================================================================

# Flattens nested file lists into absolute paths, since the prover reads the
# sources from its own work folder.
define fv_flatten
flatten() { while read -r line; do \
  case "$$line" in \
    "") ;; \
    -f\ *) flatten < "$${line#-f }";; \
    *) echo "$(CURDIR)/$$line";; \
  esac; done; }; \
for list in $(1); do flatten < $$list; done
endef

# The longest proofs start first, so that none of them is left to the end.
FORMAL_FIRST   := move dma llr
FORMAL_ORDER   := $(foreach proof,$(FORMAL_FIRST),$(filter $(proof),$(FORMAL_PROOFS))) \
                  $(filter-out $(FORMAL_FIRST),$(FORMAL_PROOFS))
FORMAL_RESULTS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_ORDER)))

# Each task of a proof is reported as formal-<proof>:<task>. Tasks named in
# $(KNOWN_FAILING) run and are reported, but do not fail the target.
formal-proofs: $(FORMAL_RESULTS)
	@failed=0; \
	echo "formal proof summary"; \
	for proof in $(FORMAL_PROOFS); do \
	  test -s $(FORMAL_DIR)/$$proof.result || { echo "  FAIL  formal-$$proof: no result"; failed=$$((failed + 1)); continue; }; \
	  while read -r name result; do \
	    known=$$(grep -v '^#' $(KNOWN_FAILING) | awk -v t=$$name '$$1 == t' | head -n 1); \
	    case "$$result" in \
	      PASS*) echo "  PASS  $$name $${result#PASS}";; \
	      *) if [ -n "$$known" ]; then echo "  KNOWN $$name: $$result"; \
	         else echo "  FAIL  $$name: $$result"; failed=$$((failed + 1)); fi;; \
	    esac; \
	  done < $(FORMAL_DIR)/$$proof.result; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: $$failed proof task(s) failed"; exit 1; fi

# A task passes only when its log ends with DONE (PASS, rc=0) within the time
# limit. A missing .sby, task list or log is a failure.
$(FORMAL_DIR)/%.result: FORCE | formal-tools
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$* $@ && mkdir -p $(FORMAL_DIR)/$*
	@dir=$(FORMAL_DIR)/$*; sby=dv/formal/shm_fv_$*.sby; harness=dv/formal/shm_fv_$(or $(FV_HARNESS_$*),$*).sv; \
	if [ ! -f $$sby ] || [ ! -f $$harness ]; then \
	  echo "formal-$*:all FAIL (harness or .sby missing)" > $@; echo "formal: $* harness or .sby missing"; exit 0; fi; \
	cp $$sby $$dir/; \
	{ $(call fv_flatten,$(FV_LISTS_$*)); echo "$(CURDIR)/$$harness"; } > $$dir/sources.f; \
	tasks=$$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $$1}' $$sby); \
	if [ -z "$$tasks" ]; then echo "formal-$*:all FAIL (no task in the .sby)" > $@; exit 0; fi; \
	echo "formal: $* started ($$(echo $$tasks))"; \
	( cd $$dir && timeout $(FORMAL_LIMIT) $(SBY) -j $(FORMAL_SBY_JOBS) -f shm_fv_$*.sby $$tasks > sby.log 2>&1 ); status=$$?; \
	for task in $$tasks; do \
	  log=$$dir/shm_fv_$*_$$task/logfile.txt; \
	  if [ $$status -eq 124 ]; then result="FAIL (time-out after $(FORMAL_LIMIT) s)"; \
	  elif [ ! -f $$log ]; then result="FAIL (no log, see $$dir/sby.log)"; \
	  elif grep -q 'DONE (PASS, rc=0)' $$log; then \
	    result="PASS in $$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$log | tail -n 1) s"; \
	  else result="FAIL ($$(grep -o 'DONE ([A-Z]*' $$log | tail -n 1 | cut -c7-), see $$log)"; fi; \
	  echo "formal-$*:$$task $$result"; \
	done > $@; \
	sed 's/^/formal: /' $@

# =============================================================================
# Assertions in simulation
# =============================================================================

# The same properties run as concurrent assertions in the unit testbenches of
# the modules that hold them, on the event-driven simulator. The assertions
# that need a record of the traffic are bound into the module from
# dv/formal/shm_fv_bind_<unit>.sv, which is compiled after the testbench.
FORMAL_SIM_RESULTS := $(addprefix $(FORMAL_DIR)/sim/,$(addsuffix .result,$(FORMAL_SIM_TESTS)))

formal-sim: $(FORMAL_SIM_RESULTS)
	@failed=0; \
	for test in $(FORMAL_SIM_TESTS); do \
	  grep -qx PASS $(FORMAL_DIR)/sim/$$test.result || { \
	    echo "formal: simulation $$test: $$(cat $(FORMAL_DIR)/sim/$$test.result)"; failed=$$((failed + 1)); }; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: $$failed simulation run(s) failed"; exit 1; fi

$(FORMAL_DIR)/sim/%.result: FORCE
	@mkdir -p $(@D)
	@unit=$(firstword $(subst -b, ,$*)); build=$(lastword $(subst -b, ,$*)); \
	list=$(@D)/$*.f; bind=dv/formal/shm_fv_bind_$$unit.sv; \
	{ cat dv/unit/$$unit/tb.f; if [ -f $$bind ]; then echo $$bind; fi; } > $$list; \
	if $(call sim_run,tb_$$unit,$$list,$$build,$(SEED),$(@D)/$*.log) \
	   && grep -qx 'PASS' $(@D)/$*.log && ! grep -q '^FAIL' $(@D)/$*.log; then \
	  result=PASS; else result="FAIL (see $(@D)/$*.log)"; fi; \
	echo "$$result" > $@; echo "formal: simulation $* $$result"
