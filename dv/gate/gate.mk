# =============================================================================
# gate.mk
# Tests of the synthesized small-build netlist
# =============================================================================

GATE_OUT     := $(BUILD_DIR)/gate
GATE_NETLIST := $(BUILD_DIR)/synth/b1/shm_syn_top.v
GATE_CELLS   := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_MODELS  := dv/gate/fakeregfile_32x46.sv dv/gate/fakeregfile_128x64.sv
GATE_TEST    ?= e2e_single

.PHONY: gate-test gate-reset gate-harness

gate-test: gate-reset gate-harness

# The netlist of make synth, made again when the RTL is newer.
$(GATE_NETLIST): $(PNR_SOURCES)
	$(MAKE) --no-print-directory BUILD_DIR=$(BUILD_DIR) synth-b1

# =============================================================================
# Reset from unknown state, four states
# =============================================================================

gate-reset: $(GATE_NETLIST)
	@mkdir -p $(GATE_OUT)
	@test -n "$(GATE_CELLS)" || { echo "gate: no ASAP7 cell models under $(FLOW_HOME)"; exit 1; }
	@printf '%s\n' rtl/pkg/shm_pkg.sv $(GATE_CELLS) $(GATE_MODELS) $(GATE_NETLIST) \
	  dv/gate/tb_gate_reset.sv > $(GATE_OUT)/reset.f
	@$(call gate_sim_run,tb_gate_reset,$(GATE_OUT)/reset.f,$(GATE_OUT)/reset.log) \
	  && grep -qx 'PASS' $(GATE_OUT)/reset.log \
	  || { tail -n 20 $(GATE_OUT)/reset.log; echo "gate-reset: FAIL, see $(GATE_OUT)/reset.log"; exit 1; }
	@grep 'control outputs known' $(GATE_OUT)/reset.log
	@echo "gate-reset: PASS"

# =============================================================================
# Harness on the netlist
# =============================================================================

GATE_VFLAGS := $(filter-out --top-module shm_tb_top,$(HARNESS_VFLAGS)) --top-module shm_tb_top \
               -Wno-UNOPTFLAT -Wno-SPECIFYIGN -Wno-MULTIDRIVEN +define+SHM_NETLIST

$(GATE_OUT)/harness/shm_harness: $(GATE_NETLIST) $(HARNESS_SRCS) dv/gate/shm_top.sv $(GATE_MODELS)
	@mkdir -p $(GATE_OUT)/harness
	@$(call gate_verilate,$(GATE_VFLAGS) -GBUILD=1 rtl/pkg/shm_pkg.sv $(GATE_CELLS) $(GATE_MODELS) \
	  $(GATE_NETLIST) dv/gate/shm_top.sv dv/tb/shm_tb_top.sv $(HARNESS_SRCS) \
	  -CFLAGS "$(HARNESS_CFLAGS) -DSHM_BUILD=1" --Mdir $(GATE_OUT)/harness -o shm_harness,$(GATE_OUT)/harness.build.log) \
	  || { tail -n 40 $(GATE_OUT)/harness.build.log; echo "gate-harness: build failed"; exit 1; }

gate-harness: $(GATE_OUT)/harness/shm_harness
	@$(GATE_OUT)/harness/shm_harness --test $(GATE_TEST) --seed 1 --vectors $(HARNESS_VECTORS) \
	  +verilator+rand+reset+2 +verilator+seed+1 > $(GATE_OUT)/$(GATE_TEST).log 2>&1 \
	  && grep -q '^PASS $(GATE_TEST)$$' $(GATE_OUT)/$(GATE_TEST).log \
	  || { tail -n 20 $(GATE_OUT)/$(GATE_TEST).log; echo "gate-harness: $(GATE_TEST) FAIL"; exit 1; }
	@echo "gate-harness: $(GATE_TEST) PASS on the small-build netlist"
