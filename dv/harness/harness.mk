HARNESS_DIR := dv/harness
HARNESS_SRCS := $(HARNESS_DIR)/arx_sim.cpp $(HARNESS_DIR)/link.cpp $(HARNESS_DIR)/firmware.cpp \
	$(HARNESS_DIR)/channel.cpp $(HARNESS_DIR)/stimulus.cpp $(HARNESS_DIR)/scenario.cpp \
	$(HARNESS_DIR)/gain.cpp $(HARNESS_DIR)/range.cpp $(HARNESS_DIR)/switch.cpp \
	$(HARNESS_DIR)/stages.cpp $(HARNESS_DIR)/relock.cpp
HARNESS_HDRS := $(wildcard $(HARNESS_DIR)/*.h) sw/arx_rx_regs.h
HARNESS_MODEL := dv/model/arx_model.cpp
HARNESS_OBJ := $(BUILD_DIR)/arx_sim_obj
HARNESS_RTL := $(filter-out +%,$(shell cat $(RTL_F) $(SVA_F) 2>/dev/null))
HARNESS_VLT := $(HARNESS_DIR)/arx_top.vlt $(WAIVERS)

# units in the design file list, so that the harness takes the detector latency and replays
# commits and calibration updates once they exist, and ARX_NETLIST=0 for a build that may read
# signals inside arx_top
HARNESS_DEFINES = -DARX_LANES=$(LANES) \
	-DARX_DETECTOR=$(if $(filter %/arx_mlse.v,$(HARNESS_RTL)),1,0) \
	-DARX_ADAPT=$(if $(filter %/arx_adapt.v,$(HARNESS_RTL)),1,0) \
	-DARX_TICAL=$(if $(filter %/arx_tical.v,$(HARNESS_RTL)),1,0) \
	-DARX_NETLIST=0
TOP_CASES := dv/tests/cases/top_tests.txt
# the 200G build runs a selection of the directed tests and tests of its own
ifeq ($(BUILD),200g)
TOP_CASES := $(BUILD_DIR)/top_200g_cases.txt
endif
TOP_LONG_CASES := dv/tests/cases/top_long.txt
RANDOM_CASES = dv/tests/cases/random_$(BUILD).txt
RANDOM_LONG_CASES := dv/tests/cases/random_long.txt
TOP_JOBS ?= $(shell nproc)
HARNESS_JOBS ?= $(shell nproc)
TOP_TIMEOUT ?= 900
TOP_LONG_TIMEOUT ?= 7200

# the 200G resets of the register header by name, which the firmware's reset rule looks up
HARNESS_RESETS := $(HARNESS_OBJ)/arx_resets_200g.h

$(HARNESS_RESETS): sw/arx_rx_regs.h $(HARNESS_DIR)/resets_200g.awk
	@mkdir -p $(@D)
	awk -f $(HARNESS_DIR)/resets_200g.awk $< > $@

$(BUILD_DIR)/arx_sim: $(HARNESS_SRCS) $(HARNESS_HDRS) $(HARNESS_MODEL) dv/model/arx_model.h \
		$(HARNESS_VLT) $(RTL_F) $(SVA_F) $(HARNESS_RTL) $(wildcard rtl/include/*.vh) $(HARNESS_RESETS)
	@mkdir -p $(HARNESS_OBJ)
	$(VERILATOR) $(VFLAGS_COMMON) --cc --exe --threads 1 \
		--top-module arx_top -GLANES=$(LANES) --Mdir $(HARNESS_OBJ) -o arx_sim \
		-CFLAGS "$(HARNESS_DEFINES)" \
		-CFLAGS "-I$(abspath $(HARNESS_DIR)) -I$(abspath dv/model) -I$(abspath sw)" \
		$(HARNESS_VLT) -f $(RTL_F) -f $(SVA_F) \
		$(abspath $(HARNESS_SRCS) $(HARNESS_MODEL))
	$(MAKE) -C $(HARNESS_OBJ) -f Varx_top.mk $(SIM_OPT) $(call sim_jobs,$(HARNESS_JOBS))
	cp $(HARNESS_OBJ)/arx_sim $@

$(BUILD_DIR)/top_200g_cases.txt: dv/tests/cases/top_tests.txt dv/tests/cases/top_200g.txt \
		$(HARNESS_DIR)/select_cases.awk
	@mkdir -p $(@D)
	awk -f $(HARNESS_DIR)/select_cases.awk dv/tests/cases/top_tests.txt dv/tests/cases/top_200g.txt > $@

.PHONY: test-top test-top-long test-random test-random-long sweep
# directed and random tests in one pool, so that the long ones start first whatever the list
$(BUILD_DIR)/top_cases.txt: $(TOP_CASES) $(RANDOM_CASES)
	@mkdir -p $(BUILD_DIR)
	cat $(RANDOM_CASES) $(TOP_CASES) > $@

test-top: $(BUILD_DIR)/arx_sim $(BUILD_DIR)/top_cases.txt
	bash $(HARNESS_DIR)/run_top.sh $(BUILD_DIR)/arx_sim $(BUILD) $(BUILD_DIR)/top_cases.txt \
		$(HARNESS_DIR)/xfail.txt $(BUILD_DIR)/top $(TOP_JOBS) $(TOP_TIMEOUT)

test-random: $(BUILD_DIR)/arx_sim
	bash $(HARNESS_DIR)/run_top.sh $(BUILD_DIR)/arx_sim $(BUILD) $(RANDOM_CASES) \
		$(HARNESS_DIR)/xfail.txt $(BUILD_DIR)/random $(TOP_JOBS) $(TOP_TIMEOUT)

# more seeds and longer runs than CI takes
test-random-long: $(BUILD_DIR)/arx_sim
	bash $(HARNESS_DIR)/run_top.sh $(BUILD_DIR)/arx_sim $(BUILD) $(RANDOM_LONG_CASES) \
		$(HARNESS_DIR)/xfail.txt $(BUILD_DIR)/random_long $(TOP_JOBS) $(TOP_LONG_TIMEOUT)

# runs too long for CI
test-top-long: $(BUILD_DIR)/arx_sim
	bash $(HARNESS_DIR)/run_top.sh $(BUILD_DIR)/arx_sim $(BUILD) $(TOP_LONG_CASES) \
		$(HARNESS_DIR)/xfail.txt $(BUILD_DIR)/top_long $(TOP_JOBS) $(TOP_LONG_TIMEOUT)

# SER curve of one channel, flat unless CHANNEL names another
sweep: $(BUILD_DIR)/arx_sim
	$(BUILD_DIR)/arx_sim --sweep snr=15:22:0.5 --channel $(CHANNEL) --seed 1 \
		--out $(BUILD_DIR)/ser_$(CHANNEL).csv

# jitter target of the requirements: detector SER with the tone against the same link without it
JITTER_RUN = --channel flat --snr 18.3 --ppm 150 --pattern prbs31 --symbols 3000000 --seed 11 --eye off
.PHONY: jitter
jitter: $(BUILD_DIR)/arx_sim
	$(BUILD_DIR)/arx_sim $(JITTER_RUN) > $(BUILD_DIR)/jitter_off.log
	$(BUILD_DIR)/arx_sim $(JITTER_RUN) --sj 0.2,20000 > $(BUILD_DIR)/jitter_on.log
	@awk '/^detector SER:/ { ser[FILENAME] = $$3 } \
	  END { off = ser["$(BUILD_DIR)/jitter_off.log"]; on = ser["$(BUILD_DIR)/jitter_on.log"]; \
	        if (off == "" || on == "" || off <= 0) { print "jitter: SER missing from the logs"; exit 1 } \
	        printf "jitter: SER %.3e with the tone, %.3e without, ratio %.2f (required at most 2)\n", on, off, on / off }' \
	  $(BUILD_DIR)/jitter_off.log $(BUILD_DIR)/jitter_on.log

# SER per reliability grade on the flat and optical channels, at the nominal gain and after a
# gain write of 1.25 in traffic
GRADE_SNR_flat ?= 16.0
GRADE_SNR_optical ?= 16.5
GRADE_SYMBOLS ?= 20000000
GRADE_TIMEOUT ?= 1800
GRADE_DIR = $(BUILD_DIR)/grades
GRADE_CASES := flat_nominal flat_gain optical_nominal optical_gain
GRADE_LOGS = $(GRADE_CASES:%=$(GRADE_DIR)/%.log)
comma := ,
grade_channel = $(firstword $(subst _, ,$(1)))
grade_write = $(if $(filter %_gain,$(1)),--gain-write +2000$(comma)1.25)

# the write is made at 32 dB, because its own check allows no delivered error around the step,
# and the noise is raised 6,000 cycles after data valid, 2,000 before the count starts
# The background gain step is off in every run, because after the fall in SNR it would take back
# the written gain and the run would no longer measure the grades at the higher signal scale.
.PHONY: grades $(GRADE_LOGS)
$(GRADE_LOGS): $(GRADE_DIR)/%.log: $(BUILD_DIR)/arx_sim
	@mkdir -p $(@D)
	timeout $(GRADE_TIMEOUT) $(BUILD_DIR)/arx_sim --channel $(call grade_channel,$*) --snr 32 \
		--snr-step +6000,$(GRADE_SNR_$(call grade_channel,$*)) --ppm 150 --pattern prbs31 \
		$(call grade_write,$*) --gain-step off --count-from +8000 --symbols $(GRADE_SYMBOLS) --grade-ser \
		--watchdog 70000 --eye off --seed 31 > $@ 2>&1; echo "exit status $$?" >> $@

grades: $(GRADE_LOGS)
	@awk -f $(HARNESS_DIR)/grades.awk $(GRADE_LOGS)
