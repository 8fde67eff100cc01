UNIT_DIR := $(BUILD_DIR)/unit
# every detector decoder is the same, and the 144-lane detector bench takes about half an hour to
# compile, so the detector bench runs at 72 and 18 lanes with the small build only
UNIT_BENCHES_SHIPPED := ffe slicer ingress retime seq decode cdr csr adapt mon \
  $(if $(filter small,$(BUILD)),mlse)
# The 288-lane top is too large for a CI run, so the 200G build runs the benches of the units whose
# logic depends on LANES. A bench named here whose source is missing fails the run.
UNIT_BENCHES_200G := cdr csr slicer adapt mon retime
UNIT_BENCHES := $(if $(filter 200g,$(BUILD)),$(UNIT_BENCHES_200G),$(UNIT_BENCHES_SHIPPED))
UNIT_REDUCED := 18
# the reduced size is the same in both builds, so it runs with the small build only
UNIT_REDUCED_BENCHES := $(if $(filter small,$(BUILD)),ffe slicer mlse)
UNIT_SEEDS := 1 2 3
UNIT_CYCLES := 3000
# the clock-loop bench draws its control phases slowly, and 10,000 cycles leave seeds 2 and 3 short
# of the hold-shift goals at 144 lanes
UNIT_CYCLES_cdr := 20000
# pclk cycles of the register-file bench, split over four clock ratios
UNIT_CYCLES_csr := 40000
unit_bench = $(firstword $(subst _, ,$(1)))
# arx_top gives the timing correction its seven-weight reach from 288 lanes on, and so does the bench
unit_parameters = $(if $(filter retime,$(1)),$(shell test $(2) -ge 288 && echo -GSLOPE_REACH=3))
unit_cycles = $(or $(UNIT_CYCLES_$(call unit_bench,$(1))),$(UNIT_CYCLES))
UNIT_RUNS := $(foreach b,$(UNIT_BENCHES),$(b)_$(LANES)) $(foreach b,$(UNIT_REDUCED_BENCHES),$(b)_$(UNIT_REDUCED))
UNIT_RTL := $(filter-out +%,$(shell cat $(RTL_F)))
UNIT_SVA := $(wildcard $(SVA_F))
UNIT_SVA_RTL := $(if $(UNIT_SVA),$(filter-out +%,$(shell cat $(SVA_F))))
UNIT_MODEL := dv/model/arx_model.cpp dv/model/arx_model.h
UNIT_CXX ?= g++
UNIT_EXTRA ?=

# lint has its own target, so warnings here do not stop a functional run
UNIT_VFLAGS = $(VFLAGS_COMMON) -Wno-fatal --cc --exe $(UNIT_EXTRA) \
	-f $(RTL_F) $(if $(UNIT_SVA),-f $(SVA_F)) \
	-CFLAGS -I$(abspath dv/model) -CFLAGS -I$(abspath dv/unit) -CFLAGS -I$(abspath sw) \
	$(abspath dv/model/arx_model.cpp)

UNIT_BINARIES := $(foreach r,$(UNIT_RUNS),$(UNIT_DIR)/$(r)/arx_$(call unit_bench,$(r))_tb)
UNIT_CHECKS := $(foreach r,$(UNIT_RUNS),$(foreach s,$(UNIT_SEEDS),unit-run-$(r)-seed$(s)))

# every bench run is a target of its own, so the runs share the job slots with the builds
.PHONY: test-unit unit-build unit-model $(UNIT_CHECKS)
test-unit: unit-model $(UNIT_CHECKS)

unit-build: $(UNIT_DIR)/arx_model_test $(UNIT_BINARIES)

unit-model: $(UNIT_DIR)/arx_model_test
	@$< > $(UNIT_DIR)/arx_model_test.log 2>&1 || { tail -n 20 $(UNIT_DIR)/arx_model_test.log; exit 1; }
	@tail -n 1 $(UNIT_DIR)/arx_model_test.log
	@grep -q '^PASS' $(UNIT_DIR)/arx_model_test.log

define UNIT_RUN_RULE
unit-run-$(1)-seed$(2): $(UNIT_DIR)/$(1)/arx_$(call unit_bench,$(1))_tb
	@log=$(UNIT_DIR)/$(1)_seed$(2).log; \
	$$< +verilator+rand+reset+2 +verilator+seed+$(2) \
	  --seed $(2) --cycles $(call unit_cycles,$(1)) > $$$$log 2>&1 || { tail -n 20 $$$$log; exit 1; }; \
	tail -n 1 $$$$log; \
	grep -q '^PASS' $$$$log
endef

$(foreach r,$(UNIT_RUNS),$(foreach s,$(UNIT_SEEDS),$(eval $(call UNIT_RUN_RULE,$(r),$(s)))))

$(UNIT_DIR)/arx_model_test: dv/model/arx_model_test.cpp $(UNIT_MODEL)
	@mkdir -p $(@D)
	$(UNIT_CXX) -O2 -std=c++17 -Wall -Wextra -Idv/model -o $@ dv/model/arx_model_test.cpp dv/model/arx_model.cpp

define UNIT_BENCH_RULE
$(UNIT_DIR)/$(1)_%/arx_$(1)_tb: dv/unit/arx_$(1)_tb.cpp dv/unit/arx_unit_bench.h $(wildcard dv/unit/arx_$(1)_model.h) \
		$(if $(filter csr,$(1)),sw/arx_rx_regs.h) $(UNIT_MODEL) $(UNIT_RTL) $(UNIT_SVA_RTL) $(RTL_F) $(wildcard rtl/include/*.vh)
	@mkdir -p $$(@D)
	$(VERILATOR) $(UNIT_VFLAGS) --top-module arx_$(1) -GLANES=$$* $$(call unit_parameters,$(1),$$*) \
		-CFLAGS -DARX_LANES=$$* \
		$(abspath dv/unit/arx_$(1)_tb.cpp) --Mdir $$(@D) -o arx_$(1)_tb > $$(@D).build.log 2>&1 \
		|| { tail -n 40 $$(@D).build.log; exit 1; }
	$$(MAKE) -C $$(@D) -f Varx_$(1).mk $$(SIM_OPT) $$(call sim_jobs,2) >> $$(@D).build.log 2>&1 \
		|| { tail -n 40 $$(@D).build.log; exit 1; }
endef

$(foreach b,$(UNIT_BENCHES),$(eval $(call UNIT_BENCH_RULE,$(b))))

dv/unit/arx_%_tb.cpp:
	@echo "unit: $@ is missing" >&2; exit 1
