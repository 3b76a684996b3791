# ============================================================================
# model.mk: reference model sources and self-test
# ============================================================================
MODEL_DIR     ?= dv/top/model
MODEL_BUILD   ?= build/model
MODEL_CXX     ?= g++
MODEL_FLAGS   ?= -std=c++17 -O2 -Wall -Wextra

MODEL_SOURCES := $(MODEL_DIR)/path_model.cpp \
                 $(MODEL_DIR)/phc_model.cpp \
                 $(MODEL_DIR)/frame.cpp \
                 $(MODEL_DIR)/follower_model.cpp
MODEL_HEADER  := $(MODEL_DIR)/agr_model.h $(MODEL_DIR)/follower_model.h
MODEL_TEST    := $(MODEL_BUILD)/test_model

.PHONY: model-selftest

$(MODEL_TEST): $(MODEL_SOURCES) $(MODEL_DIR)/test_model.cpp $(MODEL_HEADER)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_FLAGS) -o $@ $(MODEL_SOURCES) $(MODEL_DIR)/test_model.cpp -lz

model-selftest: $(MODEL_TEST)
	$(MODEL_TEST)
