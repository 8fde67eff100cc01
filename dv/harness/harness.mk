HARNESS_DIR := dv/harness
HARNESS_SRCS := $(HARNESS_DIR)/arx_sim.cpp $(HARNESS_DIR)/link.cpp $(HARNESS_DIR)/channel.cpp
HARNESS_HDRS := $(wildcard $(HARNESS_DIR)/*.h)
HARNESS_MODEL := dv/model/arx_model.cpp
HARNESS_OBJ := $(BUILD_DIR)/arx_sim_obj
HARNESS_RTL := $(filter-out +%,$(shell cat $(RTL_F) $(SVA_F) 2>/dev/null))
HARNESS_VLT := $(HARNESS_DIR)/arx_top.vlt $(WAIVERS)
TOP_CASES := dv/tests/cases/top_tests.txt

$(BUILD_DIR)/arx_sim: $(HARNESS_SRCS) $(HARNESS_HDRS) $(HARNESS_MODEL) dv/model/arx_model.h \
		$(HARNESS_VLT) $(RTL_F) $(SVA_F) $(HARNESS_RTL)
	@mkdir -p $(HARNESS_OBJ)
	$(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 --threads 1 \
		--top-module arx_top -GLANES=$(LANES) --Mdir $(HARNESS_OBJ) -o arx_sim \
		-CFLAGS "-DARX_LANES=$(LANES) -I$(abspath $(HARNESS_DIR)) -I$(abspath dv/model)" \
		$(HARNESS_VLT) -f $(RTL_F) -f $(SVA_F) \
		$(abspath $(HARNESS_SRCS) $(HARNESS_MODEL))
	cp $(HARNESS_OBJ)/arx_sim $@

.PHONY: test-top sweep
test-top: $(BUILD_DIR)/arx_sim
	bash $(HARNESS_DIR)/run_top.sh $(BUILD_DIR)/arx_sim $(BUILD) $(TOP_CASES) \
		$(HARNESS_DIR)/xfail.txt $(BUILD_DIR)/top

sweep: $(BUILD_DIR)/arx_sim
	$(BUILD_DIR)/arx_sim --sweep snr=15:22:0.5 --channel flat --seed 1 \
		--out $(BUILD_DIR)/ser_flat.csv

# jitter target of the requirements: final-slicer SER with the tone against the same link without it
JITTER_RUN = --channel flat --snr 18.3 --ppm 150 --pattern prbs31 --symbols 3000000 --seed 11
.PHONY: jitter
jitter: $(BUILD_DIR)/arx_sim
	$(BUILD_DIR)/arx_sim $(JITTER_RUN) > $(BUILD_DIR)/jitter_off.log
	$(BUILD_DIR)/arx_sim $(JITTER_RUN) --sj 0.2,20000 > $(BUILD_DIR)/jitter_on.log
	@awk '/^slicer SER:/ { ser[FILENAME] = $$3 } \
	  END { off = ser["$(BUILD_DIR)/jitter_off.log"]; on = ser["$(BUILD_DIR)/jitter_on.log"]; \
	        if (off == "" || on == "" || off <= 0) { print "jitter: SER missing from the logs"; exit 1 } \
	        printf "jitter: SER %.3e with the tone, %.3e without, ratio %.2f (required at most 2)\n", on, off, on / off }' \
	  $(BUILD_DIR)/jitter_off.log $(BUILD_DIR)/jitter_on.log
