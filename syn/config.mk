# =============================================================================
# config.mk
# OpenROAD flow settings of the Shumen-SCL layouts on ASAP7
# =============================================================================

SHM_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SHM_LAYOUT ?= regs
SHM_TOP    ?= shm_regs

export PLATFORM         = asap7
export DESIGN_NAME      = $(SHM_TOP)
export DESIGN_NICKNAME  = $(SHM_LAYOUT)

# =============================================================================
# Sources
# =============================================================================

# The netlist comes from synthesis, so the flow reads no RTL.
export SYNTH_NETLIST_FILES ?= $(WORK_HOME)/syn/$(SHM_TOP).v
export VERILOG_FILES        = $(SYNTH_NETLIST_FILES)
export SDC_FILE             = $(SHM_ROOT)/syn/constraints.sdc

# =============================================================================
# Macros
# =============================================================================

SHM_MACROS ?=

export ADDITIONAL_LEFS  = $(foreach macro,$(SHM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(SHM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

export MACRO_PLACE_HALO = 2 2

ifneq ($(strip $(SHM_MACROS)),)
export MACRO_PLACEMENT_TCL = $(SHM_ROOT)/syn/pnr_macros.tcl
endif

# =============================================================================
# Corners
# =============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================

# The store is eight register files and a few thousand cells, so its core is
# sized for four macros a column rather than for its cells, 1.8 times as high
# as it is wide. At 2.0 the router left spacing faults between vias on
# neighbouring pins at the edge of the right column.
ifeq ($(SHM_LAYOUT),store)
export CORE_UTILIZATION  ?= 20
export CORE_ASPECT_RATIO ?= 1.8
else
export CORE_UTILIZATION  ?= 40
endif
export PLACE_DENSITY     ?= 0.60

# =============================================================================
# Timing repair
# =============================================================================

# Repair aims past zero because extraction after detailed routing moves
# slack by a few picoseconds against the global-route estimate.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN  = 10

# =============================================================================
# Hooks
# =============================================================================

# Reset release is timed from the clock tree on.
export PRE_CTS_TCL           = $(SHM_ROOT)/syn/pnr_reset.tcl
export POST_FINAL_REPORT_TCL = $(SHM_ROOT)/syn/pnr_final.tcl
