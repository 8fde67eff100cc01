GATE_LANES ?= 36
GATE_HIERARCHICAL ?= 1
GATE_NAME = arx_top_$(GATE_LANES)
GATE_DIR = build/gate/$(GATE_NAME)
GATE_RESULTS = $(SYN_WORK)/results/asap7/$(GATE_NAME)/base
GATE_NETLIST = $(GATE_RESULTS)/1_2_yosys.v
GATE_RTL = $(filter %.v,$(shell cat $(RTL_F)))
ICARUS ?= iverilog
VVP ?= vvp

# cell functions from the slow-corner Liberty files of the flow, cell models of the PDK for Icarus
GATE_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBS = $(wildcard $(addprefix $(GATE_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib))
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(wildcard $(GATE_CELL_DIR)/empty.v)

.PHONY: gate-synth gate-sim gate-sim-rtl gate-reset gate-reset-logic gate-reset-yosys gate-reset-rtl gate-tools

gate-tools:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "gate: FLOW_HOME does not point to OpenROAD-flow-scripts" >&2; exit 1; }
	@test $(words $(GATE_LIBS)) -eq 5 || \
	  { echo "gate: the five RVT slow-corner Liberty files are not under $(GATE_LIB_DIR)" >&2; exit 1; }
	@test $(words $(GATE_CELL_MODELS)) -eq 6 || \
	  { echo "gate: the RVT cell models and empty.v are not under $(GATE_CELL_DIR)" >&2; exit 1; }

# synthesis of the whole block, the synthesis step of synth-unit without its timing report
gate-synth: $(GATE_NETLIST)

$(GATE_NETLIST): $(RTL_F) $(GATE_RTL) $(wildcard rtl/include/*.vh) syn/config.mk syn/constraint.sdc syn/merge_copies.tcl | gate-tools
	rm -rf $(SYN_WORK)/*/asap7/$(GATE_NAME)
	$(SYN_FLOW) $@

$(GATE_NETLIST): UNIT = arx_top
$(GATE_NETLIST): UNIT_LANES = $(GATE_LANES)
$(GATE_NETLIST): SYNTH_HIERARCHICAL = $(GATE_HIERARCHICAL)

# one cold start on the flat channel, with the harness reading the netlist
GATE_SIM_OBJ = $(GATE_DIR)/sim_obj
GATE_POINTS = ffe_y:$$(($(GATE_LANES) * 10)) ffe_valid:1 slicer_dec:$$(($(GATE_LANES) * 2)) \
  retime_y:$$(($(GATE_LANES) * 10)) final_dec:$$(($(GATE_LANES) * 2)) seq_state:3 cdr_freq:28
GATE_DEFINES = -DARX_LANES=$(GATE_LANES) \
  $(filter -DARX_DETECTOR=% -DARX_ADAPT=% -DARX_TICAL=%,$(HARNESS_DEFINES)) \
  -DARX_NETLIST=1
GATE_SEED ?= 1
GATE_RUN = --channel flat --snr 32 --ppm 150 --adc-offset 6 --adc-gain 0.05 --adc-skew 0.05 \
  --pattern prbs31 --symbols 288000 --expect-detector --expect-errors 0 --prbs-check \
  --watchdog 70000 --seed 31 --eye off +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED)

# The same cold start on the RTL at the lane count of the netlist, with the bit-exact model checked,
# as the reference for the netlist and the way to run a build other than the shipped two.
GATE_RTL_SIM_OBJ = $(GATE_DIR)/rtl_sim_obj

$(GATE_DIR)/arx_sim_rtl: LANES = $(GATE_LANES)
$(GATE_DIR)/arx_sim_rtl: $(HARNESS_SRCS) $(HARNESS_HDRS) $(HARNESS_MODEL) dv/model/arx_model.h \
		$(HARNESS_VLT) $(RTL_F) $(SVA_F) $(HARNESS_RTL)
	@mkdir -p $(GATE_RTL_SIM_OBJ)
	$(VERILATOR) $(VFLAGS_COMMON) --cc --exe --threads 1 \
	  --top-module arx_top -GLANES=$(GATE_LANES) --Mdir $(GATE_RTL_SIM_OBJ) -o arx_sim \
	  -CFLAGS "$(HARNESS_DEFINES)" \
	  -CFLAGS "-I$(abspath $(HARNESS_DIR)) -I$(abspath dv/model) -I$(abspath sw)" \
	  $(HARNESS_VLT) -f $(RTL_F) -f $(SVA_F) \
	  $(abspath $(HARNESS_SRCS) $(HARNESS_MODEL)) \
	  > $(GATE_DIR)/verilate_rtl.log 2>&1 || { tail -20 $(GATE_DIR)/verilate_rtl.log; exit 1; }
	$(MAKE) -C $(GATE_RTL_SIM_OBJ) -f Varx_top.mk $(SIM_OPT) $(call sim_jobs,$(HARNESS_JOBS))
	cp $(GATE_RTL_SIM_OBJ)/arx_sim $@

gate-sim-rtl: $(GATE_DIR)/arx_sim_rtl
	$(GATE_DIR)/arx_sim_rtl $(GATE_RUN) --check-model > $(GATE_DIR)/sim_rtl.log 2>&1; status=$$?; \
	  tail -20 $(GATE_DIR)/sim_rtl.log; test $$status -eq 0 && grep -q '^RESULT PASS$$' $(GATE_DIR)/sim_rtl.log

$(GATE_DIR)/arx_top_observed.v: $(GATE_NETLIST) dv/gate/observe.py
	@mkdir -p $(GATE_DIR)
	$(PYTHON) dv/gate/observe.py $(GATE_NETLIST) $@ $(GATE_POINTS)

# Verilator runs out of memory on the cell instances of the small build, so each cell is written as
# the logic of its Liberty function inside the unit that holds it
$(GATE_DIR)/arx_top_mapped.v: $(GATE_DIR)/arx_top_observed.v dv/gate/cells_to_logic.py | gate-tools
	$(PYTHON) dv/gate/cells_to_logic.py $< $@ --liberty $(GATE_LIBS)

# The netlist takes about 11 minutes to verilate and its C++ far longer to compile, so the two steps
# are separate rules and an interrupted compile starts again from the objects it has.
GATE_SIM_JOBS ?= 4
# At -O1 a file of the netlist's C++ took one to two minutes on a loaded host, so it is compiled at -O0.
GATE_SIM_OPT ?= $(subst OPT_FAST=-O1,OPT_FAST=-O0,$(SIM_OPT))

$(GATE_SIM_OBJ)/Varx_top.mk: $(GATE_DIR)/arx_top_mapped.v dv/gate/fakeram7_256x32.v dv/gate/arx_top_gate.vlt \
		$(HARNESS_SRCS) $(HARNESS_HDRS) $(HARNESS_MODEL) dv/model/arx_model.h
	@mkdir -p $(GATE_SIM_OBJ)
	$(VERILATOR) --cc --exe --threads 1 -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	  --x-initial unique --x-assign unique \
	  --top-module arx_top --Mdir $(GATE_SIM_OBJ) -o arx_sim \
	  -CFLAGS "$(GATE_DEFINES)" \
	  -CFLAGS "-I$(abspath $(HARNESS_DIR)) -I$(abspath dv/model) -I$(abspath sw)" \
	  dv/gate/arx_top_gate.vlt $(GATE_DIR)/arx_top_mapped.v dv/gate/fakeram7_256x32.v \
	  $(abspath $(HARNESS_SRCS) $(HARNESS_MODEL)) \
	  > $(GATE_DIR)/verilate.log 2>&1 || { tail -20 $(GATE_DIR)/verilate.log; exit 1; }

$(GATE_DIR)/arx_sim: $(GATE_SIM_OBJ)/Varx_top.mk
	$(MAKE) -C $(GATE_SIM_OBJ) -f Varx_top.mk $(GATE_SIM_OPT) $(call sim_jobs,$(GATE_SIM_JOBS))
	cp $(GATE_SIM_OBJ)/arx_sim $@

gate-sim: $(GATE_DIR)/arx_sim
	$(GATE_DIR)/arx_sim $(GATE_RUN) > $(GATE_DIR)/sim.log 2>&1; status=$$?; \
	  tail -20 $(GATE_DIR)/sim.log; test $$status -eq 0 && grep -q '^RESULT PASS$$' $(GATE_DIR)/sim.log

# the netlist from unknown flops, through both resets, with every control output checked per bit
GATE_RESET_NETLIST ?= $(GATE_NETLIST)
GATE_RESET_OUT ?= $(GATE_DIR)/reset

# compile and run the reset testbench: output folder, then the netlist and its cell models
define gate_reset_run
	@mkdir -p $(1)
	$(ICARUS) -g2012 -o $(1)/reset.vvp -s arx_gate_reset_tb -Irtl/include \
	  -Parx_gate_reset_tb.LANES=$(GATE_LANES) dv/gate/arx_gate_reset_tb.v dv/gate/fakeram7_256x32.v \
	  $(2) > $(1)/compile.log 2>&1 || { tail -20 $(1)/compile.log; exit 1; }
	$(VVP) -n $(1)/reset.vvp > $(1)/reset.log 2>&1; status=$$?; \
	  cat $(1)/reset.log; test $$status -eq 0 && \
	  grep -q '^RESULT PASS$$' $(1)/reset.log && ! grep -q '^FAIL' $(1)/reset.log
endef

gate-reset: $(GATE_RESET_NETLIST) dv/gate/arx_gate_reset_tb.v dv/gate/fakeram7_256x32.v | gate-tools
	$(call gate_reset_run,$(GATE_RESET_OUT),$(GATE_RESET_NETLIST) $(GATE_CELL_MODELS))

# Icarus needs more than 7 GB to compile the netlist with the PDK's cell models even at 36 lanes, so
# the same check also runs on the netlist with every cell written as its Liberty function.
GATE_RESET_LOGIC_NETLIST ?= $(GATE_DIR)/arx_top_logic.v
GATE_RESET_LOGIC_OUT ?= $(GATE_DIR)/reset_logic

gate-reset-logic: $(GATE_RESET_LOGIC_NETLIST) dv/gate/arx_gate_reset_tb.v dv/gate/fakeram7_256x32.v
	$(call gate_reset_run,$(GATE_RESET_LOGIC_OUT),$(GATE_RESET_LOGIC_NETLIST))

# the same testbench on the RTL, whose LANES is set from a second top because the netlist has none
GATE_RTL_OUT = build/gate/rtl_$(GATE_LANES)

gate-reset-rtl: dv/gate/arx_gate_reset_tb.v $(GATE_RTL)
	@mkdir -p $(GATE_RTL_OUT)
	printf 'module arx_gate_rtl_lanes;\n  defparam arx_gate_reset_tb.u_dut.LANES = $(GATE_LANES);\nendmodule\n' \
	  > $(GATE_RTL_OUT)/lanes.v
	$(ICARUS) -g2005 -o $(GATE_RTL_OUT)/reset.vvp -s arx_gate_reset_tb -s arx_gate_rtl_lanes -Irtl/include \
	  -Parx_gate_reset_tb.LANES=$(GATE_LANES) dv/gate/arx_gate_reset_tb.v $(GATE_RTL_OUT)/lanes.v $(GATE_RTL) \
	  > $(GATE_RTL_OUT)/compile.log 2>&1 || { tail -20 $(GATE_RTL_OUT)/compile.log; exit 1; }
	$(VVP) -n $(GATE_RTL_OUT)/reset.vvp > $(GATE_RTL_OUT)/reset.log 2>&1; status=$$?; \
	  cat $(GATE_RTL_OUT)/reset.log; test $$status -eq 0 && \
	  grep -q '^RESULT PASS$$' $(GATE_RTL_OUT)/reset.log && ! grep -q '^FAIL' $(GATE_RTL_OUT)/reset.log

# The same reset from unknown state in Yosys's simulator, on the netlist with every cell written as
# its Liberty function, because Icarus needs more than 6 GB for the netlist. One pin drives both
# clocks and one both resets, and the outputs are captured in the wrapper, whose nets are the only
# public ones, so the dump stays small.
GATE_YSIM_NETLIST ?= $(GATE_DIR)/arx_top_logic.v
GATE_YSIM_OUT ?= $(GATE_DIR)/ysim

$(GATE_DIR)/arx_top_logic.v: $(GATE_NETLIST) dv/gate/cells_to_logic.py | gate-tools
	@mkdir -p $(GATE_DIR)
	$(PYTHON) dv/gate/cells_to_logic.py $< $@ --liberty $(GATE_LIBS)

GATE_YSIM_SCRIPT = read_verilog $(GATE_YSIM_NETLIST) dv/gate/fakeram7_256x32.v; \
  read_verilog -Irtl/include dv/gate/arx_gate_ysim.v; chparam -set LANES $(GATE_LANES) arx_gate_ysim; \
  hierarchy -top arx_gate_ysim; proc; rename -hide */w:* arx_gate_ysim/w:* %d; \
  sim -clock clk -resetn rst_n -rstlen 16 -n 80 -q -vcd $(GATE_YSIM_OUT)/reset.vcd

gate-reset-yosys: $(GATE_YSIM_NETLIST) dv/gate/arx_gate_ysim.v dv/gate/fakeram7_256x32.v dv/gate/check_vcd.py
	@mkdir -p $(GATE_YSIM_OUT)
	$(TOOL_ENV) $(YOSYS) -q -l $(GATE_YSIM_OUT)/sim.log -p '$(GATE_YSIM_SCRIPT)'
	$(PYTHON) dv/gate/check_vcd.py $(GATE_YSIM_OUT)/reset.vcd
