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

# =============================================================================
# Layout, equivalence and netlist simulation
# =============================================================================

# $(call pnr_synth,TOP,CFG,FILELIST,OUTDIR,MACROS)
define pnr_synth
SHM_MACROS="$(5)" bash tools/pnr_synth.sh $(1) "$(2)" $(3) $(4)
endef

# $(call pnr_flow,LAYOUT,TOP,WORKDIR,MACROS,CORES)
# The stock flow with the router as its OpenROAD; the netlist and SDC of the
# synthesis step are taken as made (-o), so the flow starts at floorplan.
define pnr_flow
bash tools/pnr_flow.sh $(1) $(2) $(3) "$(4)" $(5)
endef

# $(call pnr_equiv,TOP,CFG,FILELIST,NETLIST,RUNDIR,MACROS)
define pnr_equiv
SHM_MACROS="$(6)" bash tools/pnr_equiv.sh $(1) "$(2)" $(3) $(4) $(5)
endef

# $(call gate_verilate,ARGS,LOG): a netlist testbench built as by Verilator
define gate_verilate
$(SIM_TOOL) verilate $(1) > $(2) 2>&1
endef

# $(call gate_sim_run,TOP,FILELIST,LOG): four states from unknown, cell
# timing off
define gate_sim_run
$(SIM_TOOL) sim -f $(2) --top $(1) -nospecify --seed 1 > $(3) 2>&1
endef
