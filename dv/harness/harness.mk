# =============================================================================
# harness.mk
# Top-level harness: build and run both builds
# =============================================================================

HARNESS_DIR      := dv/harness
HARNESS_OUT      := $(BUILD_DIR)/harness
HARNESS_SEED     ?= 1
HARNESS_JOBS     ?= 4
HARNESS_VECTORS  := $(BUILD_DIR)/vectors
HARNESS_KNOWN    := dv/known_failing.txt
KNOWN_JUDGE      := $(HARNESS_DIR)/shm_known.sh
HARNESS_BUILDS   := large small

HARNESS_TESTS    := e2e_single search_blind list1_sc bec_bound round_trip rm_modes \
                    rep_saturation search_corners list2_crc_bit dma_unaligned dma_errors \
                    regs_reset regs_rw regs_skew regs_meet regs_after_reset ring_wrap_full \
                    ring_priority ring_order_random fence_unfetched enable_clear \
                    reset_midtraffic irq_coalesce search_random search_max axi_extremes
HARNESS_TESTS_UCI  := uci_pc_sizes uci_boundaries uci_rm_switch uci_triangle uci_max uci_random uci_unaligned uci_errors uci_queue
HARNESS_TESTS_JOBS := pbch_vectors pbch_low_snr pbch_noise pbch_errors pbch_mixed pbch_kill_beside_hit \
                      abort_search abort_random abort_corners abort_llr_error abort_hold_other_ring
HARNESS_TESTS_EE    := ee_search_p2 ee_search_p3 ee_pbch ee_counters ee_dis_invariance ee_limit_edge
HARNESS_TESTS_COVER := cover_abort_stages cover_abort_maint cover_desc_errors
HARNESS_TESTS_FEED  := dispatch_order llr_error_order desc_read_after_write
HARNESS_TESTS_MOVE  := move_tail move_abort move_llr_error window_deep feed_tail
HARNESS_TESTS_FAST  := fast_mixed fast_f1 fast_reuse_f1 fast_corners
HARNESS_TESTS_SHARE := share_sizes share_llr_error share_abort share_rings
HARNESS_TESTS    += $(HARNESS_TESTS_UCI) $(HARNESS_TESTS_JOBS) $(HARNESS_TESTS_EE) $(HARNESS_TESTS_COVER) \
                    $(HARNESS_TESTS_FEED) $(HARNESS_TESTS_MOVE) $(HARNESS_TESTS_FAST) $(HARNESS_TESTS_SHARE)
HARNESS_PERF     := perf_cycles perf_busy perf_busy_lat150 perf_noise_p1 perf_noise_p2 perf_noise_p3 perf_uci \
                    perf_cycles_fast perf_busy_fast perf_busy_fast_lat150 \
                    perf_noise_fast_p1 perf_noise_fast_p2 perf_noise_fast_p3
HARNESS_TESTS_REAL := perf_busy_real perf_busy_real_lat150 store_pairs_overflow store_eight_pairs
HARNESS_PERF     += $(HARNESS_TESTS_REAL)

# longest runs, which start first
HARNESS_FIRST    := ee_dis_invariance ee_counters desc_read_after_write cover_abort_stages feed_tail \
                    fast_corners ee_limit_edge move_abort

HARNESS_MODEL    := $(filter-out %_test.cpp,$(wildcard dv/model/*.cpp))
HARNESS_SRCS     := $(wildcard $(HARNESS_DIR)/*.cpp) $(HARNESS_MODEL)
HARNESS_DEPS     := $(HARNESS_SRCS) $(wildcard $(HARNESS_DIR)/*.h dv/model/*.h) \
                    dv/tb/shm_tb_top.sv rtl/shm_top.f $(wildcard rtl/*/*.f rtl/*/*.sv) $(COVER_BINDS)

HARNESS_BUILD_JOBS ?= 2
HARNESS_VERILATOR  ?= verilator

# -O1 roughly halves the C++ build time of the engine classes against the default -Os.
# CFLAGS carry no -O, so that it is not overridden.
HARNESS_VFLAGS   := --cc --exe --build -j $(HARNESS_BUILD_JOBS) --top-module shm_tb_top \
                    --assert --x-assign unique --x-initial unique \
                    -Wno-fatal -Wno-lint -Wno-style \
                    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"
HARNESS_CFLAGS   := -std=c++17 -I$(abspath dv/model) -I$(abspath $(HARNESS_DIR))

.PHONY: harness-build harness-test perf

# -----------------------------------------------------------------------------
# Builds: large is BUILD 0, small is BUILD 1
# -----------------------------------------------------------------------------

# Both builds carry the coverage instrumentation and the bind modules of
# dv/cover, so that one run of each test serves make test and make coverage.
define HARNESS_BUILD_RULE
$(HARNESS_OUT)/$(1)/shm_harness: $(HARNESS_DEPS)
	@mkdir -p $(HARNESS_OUT)/$(1)
	$(HARNESS_VERILATOR) $(HARNESS_VFLAGS) $(3) -GBUILD=$(2) -f rtl/shm_top.f dv/tb/shm_tb_top.sv $(4) \
	  $(HARNESS_SRCS) -CFLAGS "$(HARNESS_CFLAGS) -DSHM_BUILD=$(2)" \
	  --Mdir $(HARNESS_OUT)/$(1) -o shm_harness > $(HARNESS_OUT)/$(1).build.log 2>&1 \
	  || (tail -40 $(HARNESS_OUT)/$(1).build.log; false)
endef

$(eval $(call HARNESS_BUILD_RULE,large,0,$(COVER_FLAGS),$(COVER_BINDS)))
$(eval $(call HARNESS_BUILD_RULE,small,1,$(COVER_FLAGS),$(COVER_BINDS)))

harness-build: $(foreach b,$(HARNESS_BUILDS),$(HARNESS_OUT)/$(b)/shm_harness)

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# Every test runs on both builds and writes its coverage file. The summary is
# kept with the exit status of the run, so that the tests run again only when
# a build, the vectors, the test lists, the known failures or the seed change.
HARNESS_SUMMARY  := $(HARNESS_OUT)/summary.log
HARNESS_INPUTS   := $(foreach b,$(HARNESS_BUILDS),$(HARNESS_OUT)/$(b)/shm_harness) \
                    $(HARNESS_VECTORS)/dci_al8_al16.txt $(HARNESS_VECTORS)/pbch_frames.txt \
                    $(HARNESS_DIR)/harness.mk $(HARNESS_DIR)/shm_run.sh $(KNOWN_JUDGE) $(HARNESS_KNOWN) \
                    $(HARNESS_OUT)/run.settings

$(HARNESS_SUMMARY): $(HARNESS_INPUTS)
	@rm -f $@ $@.status
	@rm -rf $(COVER_DATA)/harness
	@status=0; \
	SHM_FIRST="$(HARNESS_FIRST)" bash $(HARNESS_DIR)/shm_run.sh $(HARNESS_OUT) "$(HARNESS_BUILDS)" \
	  "$(HARNESS_TESTS) $(HARNESS_PERF)" $(HARNESS_SEED) $(HARNESS_JOBS) $(HARNESS_KNOWN) $(HARNESS_VECTORS) \
	  $(COVER_DATA)/harness \
	  > $@.part 2>&1 || status=$$?; \
	echo $$status > $@.status; mv $@.part $@

$(HARNESS_OUT)/run.settings: FORCE
	@mkdir -p $(@D)
	@echo "$(HARNESS_SEED)" | cmp -s - $@ || echo "$(HARNESS_SEED)" > $@

harness-test: $(HARNESS_SUMMARY)
	@cat $(HARNESS_SUMMARY)
	@test "$$(cat $(HARNESS_SUMMARY).status)" = 0

perf: harness-build
	bash $(HARNESS_DIR)/shm_run.sh $(HARNESS_OUT) "$(HARNESS_BUILDS)" "$(HARNESS_PERF)" \
	  $(HARNESS_SEED) $(HARNESS_JOBS) $(HARNESS_KNOWN) $(HARNESS_VECTORS)
