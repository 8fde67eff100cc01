MODEL_DIR := $(BUILD_DIR)/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra
INVARIANT_SRCS := dv/model/arx_invariant.cpp dv/model/arx_model.cpp dv/harness/channel.cpp
INVARIANT_HDRS := dv/model/arx_model.h dv/harness/channel.h
INVARIANT_CASE_DIR := dv/tests/cases

# the full runs of the requirement take about a minute and stay outside CI
INVARIANT_SYMBOLS := 10000000
INVARIANT_SHORT_SYMBOLS := 1000000
INVARIANT_SHORT_CASES := --case optical --case postcursor_rho_cap --case optical_clip

.PHONY: invariant invariant-short

$(MODEL_DIR)/arx_invariant: $(INVARIANT_SRCS) $(INVARIANT_HDRS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -Idv/model -Idv/harness -o $@ $(INVARIANT_SRCS)

invariant: $(MODEL_DIR)/arx_invariant
	@$< --case-dir $(INVARIANT_CASE_DIR) --symbols $(INVARIANT_SYMBOLS) > $(MODEL_DIR)/invariant.log 2>&1; \
	  status=$$?; cat $(MODEL_DIR)/invariant.log; exit $$status

invariant-short: $(MODEL_DIR)/arx_invariant
	@$< --case-dir $(INVARIANT_CASE_DIR) --symbols $(INVARIANT_SHORT_SYMBOLS) $(INVARIANT_SHORT_CASES) \
	  > $(MODEL_DIR)/invariant_short.log 2>&1; \
	  status=$$?; cat $(MODEL_DIR)/invariant_short.log; exit $$status
