# =============================================================================
# pnr.mk
# Layouts, equivalence and netlist tests of make pnr
# =============================================================================

FLOW_HOME   ?= /opt/orfs/flow
PNR_DIR     := $(BUILD_DIR)/pnr
PNR_CORES   ?= 3
PNR_FILES   := rtl/shm_top.f
PNR_SOURCES := $(wildcard rtl/*/*.sv) $(wildcard rtl/*/*.f) rtl/shm_top.f syn/constraints.sdc

# =============================================================================
# Layouts
# =============================================================================

# Units under 40,000 cells are laid out whole at the large build's size. Rate
# recovery is laid out at the large build's size too, with its 7 LLR buffers,
# so that the layout holds the buffer hold and the move of a waiting job. The
# search unit and the encoder are laid out whole, because the only fields that
# would shrink them shorten their critical paths or remove a feature. The
# engine is laid out at the small build's size, engine 0 with its sort and CRC
# units and its 24 register-file macros.
PNR_LAYOUTS ?= regs dma cons store rrec search enc scl

PNR_TOP_regs   := shm_regs
PNR_CFG_regs   := shm_pkg::SHM_CFG_LARGE

PNR_TOP_dma    := shm_dma
PNR_CFG_dma    := shm_pkg::SHM_CFG_LARGE

PNR_TOP_cons   := shm_cons
PNR_CFG_cons   := shm_pkg::SHM_CFG_LARGE

PNR_TOP_store  := shm_cons_store
PNR_CFG_store  := shm_pkg::SHM_CFG_LARGE
PNR_MACROS_store := fakeregfile_128x64

PNR_TOP_rrec   := shm_rrec
PNR_CFG_rrec   := shm_pkg::SHM_CFG_LARGE

PNR_TOP_search := shm_search
PNR_CFG_search := shm_pkg::SHM_CFG_LARGE

PNR_TOP_enc    := shm_enc
PNR_CFG_enc    := shm_pkg::SHM_CFG_LARGE

PNR_TOP_scl    := shm_scl
PNR_CFG_scl    := shm_pkg::SHM_CFG_SMALL
PNR_MACROS_scl := fakeregfile_32x46

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_LAYOUTS))
.PRECIOUS: $(PNR_DIR)/%/syn.ok $(PNR_DIR)/%/flow.ok

pnr: $(foreach layout,$(PNR_LAYOUTS),$(PNR_DIR)/$(layout)/equiv.ok) gate-test
	$(PYTHON) syn/pnr_report.py $(PNR_DIR) $(PNR_LAYOUTS)

pnr-report:
	$(PYTHON) syn/pnr_report.py $(PNR_DIR) $(PNR_LAYOUTS)

$(addprefix pnr-,$(PNR_LAYOUTS)): pnr-%: $(PNR_DIR)/%/equiv.ok
	$(PYTHON) syn/pnr_report.py $(PNR_DIR) $*

# =============================================================================
# Steps of one layout
# =============================================================================

$(PNR_DIR)/%/syn.ok: $(PNR_SOURCES)
	@rm -f $@
	$(call pnr_synth,$(PNR_TOP_$*),$(PNR_CFG_$*),$(PNR_FILES),$(PNR_DIR)/$*/syn,$(PNR_MACROS_$*))
	@touch $@

$(PNR_DIR)/%/flow.ok: $(PNR_DIR)/%/syn.ok syn/config.mk syn/pnr_reset.tcl syn/pnr_final.tcl \
                    syn/pnr_macros.tcl
	@rm -f $@
	@rm -rf $(PNR_DIR)/$*/results $(PNR_DIR)/$*/logs $(PNR_DIR)/$*/reports $(PNR_DIR)/$*/objects
	$(call pnr_flow,$*,$(PNR_TOP_$*),$(PNR_DIR)/$*,$(PNR_MACROS_$*),$(PNR_CORES))
	@touch $@

$(PNR_DIR)/%/equiv.ok: $(PNR_DIR)/%/flow.ok
	@rm -f $@
	$(call pnr_equiv,$(PNR_TOP_$*),$(PNR_CFG_$*),$(PNR_FILES),$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v,$(PNR_DIR)/$*/equiv,$(PNR_MACROS_$*))
	@touch $@

# Netlist tests
-include dv/gate/gate.mk
