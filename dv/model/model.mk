# =============================================================================
# model.mk
# Reference model build, vectors and checks
# =============================================================================

MODEL_DIR     := dv/model
MODEL_BUILD   := $(BUILD_DIR)/model
MODEL_VECTORS := $(BUILD_DIR)/vectors
MODEL_PYTHON  := build/venv/bin/python
MODEL_CXX     ?= g++
MODEL_FLAGS   := -std=c++17 -O2 -Wall -Wextra -pthread
MODEL_THREADS ?= $(shell nproc)

MODEL_SRCS    := $(MODEL_DIR)/shm_model.cpp \
                 $(MODEL_DIR)/shm_decode.cpp \
                 $(MODEL_DIR)/shm_float.cpp \
                 $(MODEL_DIR)/shm_tables.cpp \
                 $(MODEL_DIR)/shm_jobs.cpp \
                 $(MODEL_DIR)/shm_pbch.cpp \
                 $(MODEL_DIR)/shm_uci.cpp
MODEL_HDRS    := $(MODEL_DIR)/shm_model.h \
                 $(MODEL_DIR)/shm_tables.h \
                 $(MODEL_DIR)/shm_jobs.h \
                 $(MODEL_DIR)/shm_pbch.h \
                 $(MODEL_DIR)/shm_uci.h \
                 $(MODEL_DIR)/shm_ee_settings.h

.PHONY: model-test model-tables accuracy ee-study rank-study

MODEL_TESTS   := $(MODEL_DIR)/shm_model_test.cpp \
                 $(MODEL_DIR)/shm_ee_test.cpp

$(MODEL_BUILD)/shm_model_test: $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_TESTS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_FLAGS) -o $@ $(MODEL_SRCS) $(MODEL_TESTS)

# committed tables must match a fresh dump from py3gpp
model-tables: | venv
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_PYTHON) dv/py/gen_model_tables.py $(MODEL_BUILD)/shm_tables.cpp
	cmp $(MODEL_BUILD)/shm_tables.cpp $(MODEL_DIR)/shm_tables.cpp

$(MODEL_VECTORS)/dci_al8_al16.txt: dv/py/gen_vectors.py | venv
	$(MODEL_PYTHON) dv/py/gen_vectors.py $(MODEL_VECTORS)

$(MODEL_VECTORS)/uci_stages.txt: dv/py/gen_uci_vectors.py | venv
	$(MODEL_PYTHON) dv/py/gen_uci_vectors.py $(MODEL_VECTORS)

$(MODEL_VECTORS)/pbch_frames.txt: dv/py/gen_pbch_vectors.py | venv
	$(MODEL_PYTHON) dv/py/gen_pbch_vectors.py $(MODEL_VECTORS)

# the PBCH harness tests read the same frames
harness-test: $(MODEL_VECTORS)/pbch_frames.txt

model-test: model-tables $(MODEL_BUILD)/shm_model_test $(MODEL_VECTORS)/dci_al8_al16.txt \
            $(MODEL_VECTORS)/uci_stages.txt $(MODEL_VECTORS)/pbch_frames.txt
	$(MODEL_BUILD)/shm_model_test --vectors $(MODEL_VECTORS)

# Outside CI. The results do not depend on the thread count. A miss listed
# in the known-failure list is reported and does not fail the target.
accuracy: $(MODEL_BUILD)/shm_model_test
	$(MODEL_BUILD)/shm_model_test --accuracy --frames 3000 --threads $(MODEL_THREADS) \
	  --settings $(MODEL_DIR)/shm_ee_settings.h doc/early_exit_settings.rst --known dv/known_failing.txt

ee-study: $(MODEL_BUILD)/shm_model_test
	$(MODEL_BUILD)/shm_model_test --ee-study --frames 1000 --threads $(MODEL_THREADS)

# Outside CI. Frames whose list-2 or list-4 result depends on where failed
# candidates are ranked, the first three of which are the scl testbench's cases.
rank-study: $(MODEL_BUILD)/shm_model_test
	$(MODEL_BUILD)/shm_model_test --rank-cases $(MODEL_BUILD)/rank_cases.txt 30
	head -5 $(MODEL_BUILD)/rank_cases.txt | cmp - dv/tests/cases/scl_rank_cases.txt

# Outside CI. Schedule model of the decode feed in the busy test.
FEED_MODEL_OUT ?= $(MODEL_BUILD)/feed_model.md
FEED_THREADS   ?= 3
FEED_SRCS      := $(MODEL_DIR)/shm_feed_mix_test.cpp $(MODEL_DIR)/shm_feed_test.cpp

$(MODEL_BUILD)/shm_feed_test: $(MODEL_SRCS) $(MODEL_HDRS) $(FEED_SRCS) $(MODEL_DIR)/shm_feed.h
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_FLAGS) -o $@ $(MODEL_SRCS) $(FEED_SRCS)

.PHONY: feed-model
feed-model: $(MODEL_BUILD)/shm_feed_test
	$(MODEL_BUILD)/shm_feed_test --seeds 21 --threads $(FEED_THREADS) --out $(FEED_MODEL_OUT)
	cat $(FEED_MODEL_OUT)
