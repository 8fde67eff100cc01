BUILD ?= small

ifeq ($(BUILD),small)
LANES = 72
else ifeq ($(BUILD),large)
LANES = 144
else ifeq ($(BUILD),200g)
LANES = 288
else
$(error BUILD must be small, large or 200g, not '$(BUILD)')
endif

BUILD_DIR = build/$(BUILD)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
VFLAGS_COMMON = -Wall --assert --x-initial unique --x-assign unique -Irtl/include
# Verilated builds are compiled at -O1, which takes less than half the compile time of -O2 on the
# evaluation code, and the top-level tests run no slower. The code that runs once is compiled at -O0.
SIM_OPT = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
# Verilated objects go through the compiler cache where it is installed, with paths taken relative
# to the tree, so a mutant copy takes every object that its one-line change leaves alone from the
# clean build.
ifneq ($(shell command -v ccache 2>/dev/null),)
SIM_OPT += OBJCACHE=ccache
export CCACHE_DIR ?= $(CURDIR)/build/.ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := true
export CCACHE_MAXSIZE ?= 20G
endif
# A generated makefile takes its jobs from the caller's job server, and a serial caller gives it a pool
# of its own.
sim_jobs = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(1))
RTL_F = rtl/arx_rx.f
SVA_F = rtl/arx_sva.f
WAIVERS = rtl/lint_waivers.vlt

# lane counts of the shipped builds
SHIPPED_LANES = 72 144 288

# abc hangs without a usable terminal type or with a long temporary path
TOOL_ENV = env TMPDIR=/tmp TERM=xterm

.PHONY: all test lint elab formal model-checks mutants synth synth-unit pnr jitter-study float-sweep python-deps clean
.DELETE_ON_ERROR:

all: test

include dv/unit/unit.mk dv/harness/harness.mk dv/model/model.mk formal/formal.mk dv/coverage.mk

# the top-level simulator is the longest build, so it is started first
test: test-top test-unit

# binaries of the selected build, and under one job server those of the small and large builds and
# the unit testbenches of the 200G build, whose top-level simulator is built outside CI
TEST_BUILDS = test-build-large test-build-small
UNIT_BUILDS = unit-build-200g
.PHONY: test-build test-build-all $(TEST_BUILDS) $(UNIT_BUILDS)

test-build: $(BUILD_DIR)/arx_sim unit-build

test-build-all: $(TEST_BUILDS) $(UNIT_BUILDS)

$(TEST_BUILDS): test-build-%:
	$(MAKE) BUILD=$* test-build

$(UNIT_BUILDS): unit-build-%:
	$(MAKE) BUILD=$* unit-build

# lint
LINT_VERILATOR = $(addprefix lint-verilator-,$(SHIPPED_LANES))
LINT_SLANG = $(addprefix lint-slang-,$(SHIPPED_LANES))
.PHONY: $(LINT_VERILATOR) $(LINT_SLANG) lint-regmap

lint: $(LINT_VERILATOR) $(LINT_SLANG) lint-regmap

# the header with its field list, the RTL constants and the register tables are generated from one
# table, and the reset defines of arx_defs.vh that it names must hold its reset values
lint-regmap:
	$(PYTHON) sw/gen_regs.py --check

$(LINT_VERILATOR): lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --assert --top-module arx_top -GLANES=$* \
	  -f $(RTL_F) -f $(SVA_F) $(WAIVERS)

# slang takes every warning group but three and fails on any of them
SLANG_WARNINGS = -Weverything -Werror
# concatenations and part-selects are unsigned in Verilog-2005, so every signed wire fed by one would warn
SLANG_WARNINGS += -Wno-sign-conversion
# indexed part-selects multiply a narrow index by an integer width, which is the usual idiom
SLANG_WARNINGS += -Wno-arith-op-mismatch
# functions return through an assignment to their own name, which this check does not follow
SLANG_WARNINGS += -Wno-incomplete-return
# the top keeps outputs of units whose consumers are not built on one sink net, which Verilator's
# unused rule accepts by its name and this check reports as set but never used
SLANG_WARNINGS += -Wno-unused-but-set-net

# the detector derives its tap tables in constant functions, which pass the frontend's default step
# limit at 288 lanes
SLANG_STEPS = --max-constexpr-steps 10000000

$(LINT_SLANG): lint-slang-%:
	$(SLANG) -q $(SLANG_WARNINGS) $(SLANG_STEPS) --top arx_top -G LANES=$* -f $(RTL_F) -f $(SVA_F)

# elaboration
ELAB_TARGETS = $(addprefix elab-,$(SHIPPED_LANES))
.PHONY: $(ELAB_TARGETS)

# The small and large builds are read in parallel, because reading the equalizer takes minutes. The
# 200G build is read alone after them, because it takes about 7.5 GB.
elab:
	$(MAKE) -j2 elab-72 elab-144
	$(MAKE) elab-288

# the equalizer unrolls its partial products in procedural loops, past the frontend's default limit
ELAB_SLANG = --unroll-limit=1000000 $(SLANG_STEPS)

$(ELAB_TARGETS): elab-%:
	@mkdir -p build/elab
	$(TOOL_ENV) $(YOSYS) -q -l build/elab/arx_top_$*.log \
	  -p 'read_slang $(ELAB_SLANG) --top arx_top -G LANES=$* -f $(RTL_F) syn/fakeram7_256x32.v; script syn/elab.ys'

# mutants
# The copies compile with the options of the clean build, so that the compiler cache holds their
# unchanged objects. Top-level cases built wholly at -O0 ran for 200 s and more each, where the
# longest takes 15 s at -O1. Verilating the top-level simulator takes about 1.4 GB, so at most
# MUTANT_HEAVY_JOBS copies of it are judged at once.
MUTANT_JOBS ?= 1
MUTANT_HEAVY_JOBS ?= 3
MUTANT_SIM_OPT = $(SIM_OPT)

mutants:
	$(PYTHON) scripts/run_mutants.py --table dv/mutants/mutants.tsv --jobs $(MUTANT_JOBS) \
	  --heavy build/small/arx_sim --heavy-jobs $(MUTANT_HEAVY_JOBS) --make-args 'SIM_OPT=$(MUTANT_SIM_OPT)'

# synthesis at the slow corner
FLOW_HOME ?=
UNIT ?= arx_top
UNIT_LANES ?= 144
SYNTH_HIERARCHICAL ?= 0
SYN_NAME = $(UNIT)_$(UNIT_LANES)
SYN_WORK = $(CURDIR)/build/syn
SYN_THREADS ?= 2
SYN_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp TERM=xterm \
  ARX_ROOT=$(CURDIR) ARX_UNIT=$(UNIT) ARX_LANES=$(UNIT_LANES) ARX_NAME=$(SYN_NAME) \
  ARX_UNBUFFERED_RESET=1 SYNTH_HIERARCHICAL=$(SYNTH_HIERARCHICAL) NUM_CORES=$(SYN_THREADS) \
  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK)

# The large build is too big to time flat, so it is timed by hierarchy: every repeated block alone,
# then the top with the blocks' timing models in their place.
SYN_RESULTS = $(SYN_WORK)/results/asap7/$(SYN_NAME)/base
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(SYN_NAME)/base
SYN_HIER = $(SYN_WORK)/hier/$(SYN_NAME)
STA ?= sta
SYN_JOBS ?= 1
syn_variable = $(SYN_FLOW) -s print-$(1) | sed -n 's/^$(1): //p'
# the timing steps take the same reset exceptions as the flow
SYN_STA_ENV = $(TOOL_ENV) ARX_UNBUFFERED_RESET=1
.PHONY: synth-hier synth-netlist synth-timing synth-compare synth-flow-check synth-arcs

# the large build, or the build named on the command line
SYNTH_LANES = $(if $(filter command line environment,$(origin BUILD)),$(LANES),144)

synth:
	$(MAKE) synth-hier UNIT=arx_top UNIT_LANES=$(SYNTH_LANES)

synth-hier:
	$(MAKE) synth-netlist
	$(MAKE) synth-timing

synth-flow-check:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "synth: FLOW_HOME does not point to OpenROAD-flow-scripts" >&2; exit 1; }
	@command -v $(STA) > /dev/null || { echo "synth: $(STA) is not on PATH" >&2; exit 1; }

synth-netlist: synth-flow-check
	rm -rf $(SYN_WORK)/*/asap7/$(SYN_NAME) $(SYN_HIER)
	$(PYTHON) syn/hier_timing.py step $(SYN_HIER)/steps.tsv netlist -- \
	  $(SYN_FLOW) SYNTH_HIERARCHICAL=1 $(SYN_RESULTS)/1_2_yosys.v

# the netlist step's line is kept, so that a netlist can be timed again
synth-timing: synth-flow-check
	@test -f $(SYN_HIER)/steps.tsv || { echo "synth-timing: run make synth-netlist first" >&2; exit 1; }
	sed -i '/^netlist\t/!d' $(SYN_HIER)/steps.tsv
	libs="$$($(call syn_variable,WC_LIB_FILES))"; test -n "$$libs" && \
	cell_libs="$$($(call syn_variable,WC_NLDM_LIB_FILES))"; test -n "$$cell_libs" && \
	$(SYN_STA_ENV) $(PYTHON) syn/hier_timing.py time --hier $(SYN_HIER) --top $(UNIT) \
	  --netlist $(SYN_RESULTS)/1_2_yosys.v --sdc $(SYN_RESULTS)/1_2_yosys.sdc --libs "$$libs" \
	  --cell-libs "$$cell_libs" --sta $(STA) --threads $(SYN_THREADS) --jobs $(SYN_JOBS)
	$(PYTHON) syn/hier_summary.py $(SYN_HIER) $(SYN_REPORTS)/synth_stat.txt

# flat timing of the same netlist through the blocks' worst boundary pins, at reduced sizes only
synth-compare: synth-flow-check
	libs="$$($(call syn_variable,WC_LIB_FILES))"; test -n "$$libs" && \
	$(SYN_STA_ENV) $(PYTHON) syn/hier_timing.py step $(SYN_HIER)/compare-steps.tsv flat -- \
	  env ARX_LIBS="$$libs" ARX_NETLIST=$(SYN_RESULTS)/1_2_yosys.v ARX_TOP=$(UNIT) \
	  ARX_SDC=$(SYN_RESULTS)/1_2_yosys.sdc ARX_PINS=$(SYN_HIER)/top.rpt \
	  ARX_REPORT=$(SYN_HIER)/flat.rpt \
	  $(STA) -no_splash -no_init -threads $(SYN_THREADS) -exit syn/flat_compare.tcl
	$(PYTHON) syn/hier_compare.py $(SYN_HIER)

# hold of a synth-unit netlist at BC as the flow times it, and again with the fast-corner libraries
# alone, whose unconditional XOR and XNOR arcs then enter the timing graph
synth-arcs: synth-flow-check
	wc_libs="$$($(call syn_variable,WC_LIB_FILES))"; test -n "$$wc_libs" && \
	bc_libs="$$($(call syn_variable,BC_LIB_FILES))"; test -n "$$bc_libs" && \
	for order in flow fast; do \
	  $(SYN_STA_ENV) ARX_ORDER=$$order ARX_WC_LIBS="$$wc_libs" ARX_BC_LIBS="$$bc_libs" \
	    ARX_NETLIST=$(SYN_RESULTS)/1_2_yosys.v ARX_TOP=$(UNIT) ARX_SDC=$(SYN_RESULTS)/1_2_yosys.sdc \
	    ARX_REPORT=$(SYN_REPORTS)/arc_hold_$$order.txt \
	    $(STA) -no_splash -no_init -threads $(SYN_THREADS) -exit syn/arc_hold.tcl || exit 1; \
	done
	$(PYTHON) syn/arc_compare.py $(SYN_REPORTS)/arc_hold_flow.txt $(SYN_REPORTS)/arc_hold_fast.txt

synth-unit:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "synth-unit: FLOW_HOME does not point to OpenROAD-flow-scripts" >&2; exit 1; }
	rm -rf $(SYN_WORK)/*/asap7/$(SYN_NAME)
	$(SYN_FLOW) synth-report
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/unit_timing.tcl RUN_LOG_NAME_STEM=1_3_unit_timing
	$(PYTHON) syn/synth_summary.py $(SYN_WORK) $(SYN_NAME)

# layout of the small build, unit by unit
# A unit under 40,000 cells at 72 lanes is laid out whole. A larger one is laid out at the parameters
# below, which keep a run near an hour. The equalizer's smallest word (15 lanes) and the calibration's
# 36 slices are past what one router holds in memory, so the equalizer is laid out as its lane group
# and its word logic, and the calibration as its repeated slice, its common logic and its skew
# estimator (which has no size parameter), each at its size in the small build.
PNR_UNITS = arx_seq arx_decode arx_table arx_csr arx_mon arx_adapt arx_cdr arx_retime \
  arx_ingress arx_slicer arx_tical_slice arx_tical_common arx_tical_skew arx_ffe_group arx_ffe_word \
  arx_mlse
PNR_SIZE_arx_seq = LANES 72
PNR_SIZE_arx_decode = LANES 72
PNR_SIZE_arx_table =
PNR_SIZE_arx_csr = LANES 72
PNR_SIZE_arx_mon = LANES 72
PNR_SIZE_arx_adapt = LANES 72
PNR_SIZE_arx_cdr = LANES 72
PNR_SIZE_arx_retime = LANES 8
PNR_SIZE_arx_ingress = LANES 4
PNR_SIZE_arx_slicer = LANES 8
PNR_SIZE_arx_tical_slice = PER_SLICE 2 PER_LOG 1 TAIL 1
PNR_SIZE_arx_tical_common = LANES 72 PER_LOG 1
PNR_SIZE_arx_tical_skew =
PNR_SIZE_arx_ffe_group = GROUP_LANES 3
PNR_SIZE_arx_ffe_word = LANES 72 GROUP_LANES 9
PNR_SIZE_arx_mlse = LANES 4 DECODERS 1 BLOCK 4 ACQ 2 TRUNC 1
PNR_THREADS ?= 2
PNR_UNTIL ?= finish
PNR_WORK = $(CURDIR)/build/pnr
PNR_TARGETS = $(addprefix pnr-,$(PNR_UNITS))
pnr_name = $(subst $(eval) ,_,$(strip $(1) $(PNR_SIZE_$(1))))
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp TERM=xterm \
  ARX_ROOT=$(CURDIR) ARX_UNIT=$* ARX_PARAMS='$(PNR_SIZE_$*)' ARX_NAME=$(call pnr_name,$*) \
  NUM_CORES=$(PNR_THREADS) $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
  WORK_HOME=$(PNR_WORK)
.PHONY: $(PNR_TARGETS) pnr-sizes pnr-check flow-home

pnr: $(PNR_TARGETS)
	$(MAKE) pnr-check

pnr-sizes:
	@$(foreach unit,$(PNR_UNITS),printf '%-12s %s\n' $(unit) '$(or $(PNR_SIZE_$(unit)),no parameters)';)

pnr-check:
	$(PYTHON) syn/pnr/check_layout.py $(PNR_WORK) \
	  $(foreach unit,$(PNR_UNITS),$(unit)=$(call pnr_name,$(unit)):'$(PNR_SIZE_$(unit))')

flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME does not point to OpenROAD-flow-scripts" >&2; exit 1; }

# PNR_UNTIL stops a run after an earlier flow step (synth, floorplan, place, cts), so that the cheap
# steps of one unit can run beside the router of another; a later call resumes from there
$(PNR_TARGETS): pnr-%: flow-home
	$(PNR_FLOW) $(PNR_UNTIL)
	$(if $(filter finish,$(PNR_UNTIL)),$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr/corners.tcl RUN_LOG_NAME_STEM=7_corners)

# proofs at small sizes
formal: formal-acs formal-seq formal-csr

# models against theory and against each other, and the detector invariant on a short run
model-checks: python-deps invariant-short
	$(PYTHON) model/arx_float.py --check-theory
	$(PYTHON) model/arx_float.py --check-detectors

# studies outside CI
python-deps:
	@$(PYTHON) -c 'import numpy, scipy' 2>/dev/null || $(PYTHON) -m pip install --quiet scipy

# a build named on the command line gets its own loop-gain study and reference curve, otherwise
# the delay study covers both word sizes and the curve is the large build's
FLOAT_BUILD = $(if $(filter command line environment,$(origin BUILD)),$(BUILD))
jitter-study: python-deps
	$(PYTHON) model/arx_float.py --jitter-study $(if $(FLOAT_BUILD),--build $(FLOAT_BUILD))

# floating-point reference curve of one channel
CHANNEL ?= flat
float-sweep: python-deps
	@mkdir -p build/$(or $(FLOAT_BUILD),large)
	$(PYTHON) model/arx_float.py --build $(or $(FLOAT_BUILD),large) --sweep snr=15:22:0.5 --channel $(CHANNEL) --out build/$(or $(FLOAT_BUILD),large)/float_$(CHANNEL).csv

clean:
	rm -rf build

# netlist runs outside CI
include dv/gate/gate.mk
