# line and branch coverage of the RTL over the unit testbenches and top-level cases of the small build
COVERAGE_DIR ?= build/coverage
COVERAGE_MIN ?= 90
COVERAGE_CASES ?= $(TOP_CASES)
COVERAGE_POINTS = dv/coverage/cover_points.txt
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_OUT = $(abspath $(COVERAGE_DIR))
COVERAGE_BUILD_DIR = $(COVERAGE_DIR)/small

COVERAGE_VFLAGS = $(VFLAGS_COMMON) --coverage-line --coverage-user $(abspath dv/coverage/arx_coverage.vlt) \
  $(abspath dv/coverage/arx_coverage_dump.sv) $(abspath dv/coverage/arx_coverage_dump.cpp)

# The coverage set-up function holds one call per point, about 14,000 in the top, and GCC takes more
# than six minutes on it at -O1, so the code that runs once is compiled at -O0.
COVERAGE_SIM_OPT = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# The 72-lane detector bench is left out, because it compiles as long as the top-level simulator and
# reaches no line or branch that the 18-lane bench and the top-level cases leave uncovered.
COVERAGE_UNIT_RUNS = $(filter-out mlse_72,$(UNIT_RUNS))
COVERAGE_UNIT_COUNT = $(words $(foreach r,$(COVERAGE_UNIT_RUNS),$(UNIT_SEEDS)))

COVERAGE_MAKE = $(MAKE) BUILD=small BUILD_DIR=$(COVERAGE_BUILD_DIR) TOP_CASES=$(COVERAGE_CASES) \
  UNIT_RUNS='$(COVERAGE_UNIT_RUNS)' VFLAGS_COMMON='$(COVERAGE_VFLAGS)' SIM_OPT='$(COVERAGE_SIM_OPT)'

# every unit folder of the design list must appear in the data
COVERAGE_UNITS = $(sort $(foreach f,$(filter rtl/%.v,$(UNIT_RTL)),$(word 2,$(subst /, ,$(f)))))
COVERAGE_CASE_COUNT = $(shell cat $(COVERAGE_CASES) dv/tests/cases/random_small.txt 2>/dev/null | grep -c '^[a-z]')

# Points are merged across instances, parameter copies and runs by file, line, kind and span, so
# the hierarchy, page and point number are taken out of the keys before the merge.
COVERAGE_KEYS = s/\x01h\x02[^\x01'\'']*//; s/\x01page\x02[^\x01'\'']*//; s/\x01n\x02[^\x01'\'']*//

# the coverage builds also depend on the files that instrument them
ifeq ($(BUILD_DIR),$(COVERAGE_BUILD_DIR))
$(BUILD_DIR)/arx_sim $(UNIT_BINARIES): dv/coverage/arx_coverage.vlt dv/coverage/arx_coverage_dump.sv \
  dv/coverage/arx_coverage_dump.cpp
endif

.PHONY: coverage coverage-build coverage-check

coverage-build:
	$(if $(filter small,$(BUILD)),,$(error coverage is measured on the small build only))
	$(COVERAGE_MAKE) test-build

coverage: coverage-build
	rm -rf $(COVERAGE_OUT)/data $(COVERAGE_OUT)/source $(COVERAGE_OUT)/annotated \
	  $(COVERAGE_OUT)/small/top
	@mkdir -p $(COVERAGE_OUT)/data
	ARX_COVERAGE_DIR=$(COVERAGE_OUT)/data $(COVERAGE_MAKE) test-unit test-top
	$(MAKE) coverage-check

# A run that ends without its final block leaves no data file, so the files are counted against
# the runs. Every unit run and every passing top-level case must leave one, and a known-failing
# case may stop before its final block.
coverage-check:
	@runs=$$(ls $(COVERAGE_OUT)/data/*.dat 2>/dev/null | wc -l); \
	passed=$$(cat $(COVERAGE_BUILD_DIR)/top/*.verdict 2>/dev/null | grep -c '^PASS '); \
	least=$$(( $(COVERAGE_UNIT_COUNT) + passed )); \
	most=$$(( $(COVERAGE_UNIT_COUNT) + $(COVERAGE_CASE_COUNT) )); \
	echo "coverage: $$runs data files for $(COVERAGE_UNIT_COUNT) unit runs and $(COVERAGE_CASE_COUNT) cases, $$passed passed"; \
	[ "$$runs" -ge "$$least" ] && [ "$$runs" -le "$$most" ] || \
	  { echo "coverage: expected one data file per unit run and passing case" >&2; exit 1; }
	@mkdir -p $(COVERAGE_OUT)/source
	@for file in $(COVERAGE_OUT)/data/*.dat; do \
	  sed -e '$(COVERAGE_KEYS)' "$$file" > $(COVERAGE_OUT)/source/$${file##*/} || exit 1; \
	done
	$(VERILATOR_COVERAGE) --write $(COVERAGE_OUT)/coverage.dat $(COVERAGE_OUT)/source/*.dat
	$(VERILATOR_COVERAGE) --write-info $(COVERAGE_OUT)/coverage.info $(COVERAGE_OUT)/coverage.dat
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_OUT)/annotated --annotate-min 1 \
	  $(COVERAGE_OUT)/coverage.dat
	@echo "coverage of the small build (LANES=72) over $(COVERAGE_UNIT_COUNT) unit testbench runs" \
	  "and the $(COVERAGE_CASE_COUNT) top-level cases of $(COVERAGE_CASES) and the random list"
	@awk 'FNR == 1 { reason = "" } /coverage_off/ { print "excluded: " FILENAME ":" FNR ", " reason } \
	  { sub(/^ *\/\/ */, ""); reason = $$0 }' $(UNIT_RTL) $(wildcard rtl/include/*.vh)
	@status=0; \
	awk -v min=$(COVERAGE_MIN) -v units='$(COVERAGE_UNITS)' -v uncovered=$(COVERAGE_OUT)/uncovered.txt \
	  -f dv/coverage/arx_coverage_summary.awk $(COVERAGE_OUT)/coverage.info || status=$$?; \
	bash dv/coverage/arx_cover_points.sh $(COVERAGE_POINTS) $(COVERAGE_CASES) \
	  $(COVERAGE_BUILD_DIR)/top || status=1; \
	exit $$status
