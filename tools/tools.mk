# =============================================================================
# tools.mk
# Commands of the synthesis, elaboration-check and simulation tools
# =============================================================================

SYNTH_TOOL   ?= gatesyn
SIM_TOOL     ?= poppy
EQUIV_TOOL   ?= eqcheck
ROUTER_TOOL  ?= laypnr

TOOLS_REQUIRED := $(SYNTH_TOOL) $(SIM_TOOL) $(EQUIV_TOOL) $(ROUTER_TOOL)

# =============================================================================
# Elaboration check
# =============================================================================

# $(call elab_check,TOP,BUILD,FILELIST,LOG)
# Refuses latches, combinational loops, undriven and multiply driven nets.
define elab_check
$(SYNTH_TOOL) lint --top $(1) --rules chip --no-latches -G BUILD=$(2) -f $(3) > $(4) 2>&1
endef

# =============================================================================
# Synthesis
# =============================================================================

# $(call synth_run,TOP,BUILD,FILELIST,OUTDIR)
define synth_run
bash tools/synth.sh $(1) $(2) $(3) $(4)
endef

# =============================================================================
# Simulation
# =============================================================================

# $(call sim_run,TOP,FILELIST,BUILD,SEED,LOG): compile and run a testbench
# at once, in four states
define sim_run
$(SIM_TOOL) sim -f $(2) --top $(1) -G BUILD=$(3) --seed $(4) > $(5) 2>&1
endef
