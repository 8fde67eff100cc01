# line and branch coverage of the RTL over the unit testbenches and the small-build top-level suite
COVERAGE_DIR ?= build/coverage
COVERAGE_MIN ?= 90
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_OUT = $(abspath $(COVERAGE_DIR))

COVERAGE_VFLAGS = $(VFLAGS_COMMON) --coverage-line --coverage-user \
  dv/coverage/arx_coverage_dump.sv $(abspath dv/coverage/arx_coverage_dump.cpp)

# checkers and testbench files are left out of the figures, because they are not the design
COVERAGE_SUMMARY = \
  $$1 ~ /^SF:/ { file = substr($$0, 4); split(file, part, "/"); \
    unit = (part[1] == "rtl" && part[2] != "sva") ? part[2] : ""; next } \
  unit == "" { next } \
  /^DA:/ { split(substr($$0, 4), f, ","); lines[unit]++; if (f[2] > 0) lines_hit[unit]++ } \
  /^BRDA:/ { split(substr($$0, 6), f, ","); branches[unit]++; \
    if (f[4] != "-" && f[4] > 0) branches_hit[unit]++ } \
  function percent(hit, total) { return total ? 100 * hit / total : 100 } \
  END { \
    printf "%-10s %20s %20s\n", "unit", "lines", "branches"; \
    for (u in lines) { \
      printf "%-10s %6d/%-6d %5.1f%% %6d/%-6d %5.1f%%\n", u, lines_hit[u], lines[u], \
        percent(lines_hit[u], lines[u]), branches_hit[u], branches[u], \
        percent(branches_hit[u], branches[u]); \
      all_lines += lines[u]; all_lines_hit += lines_hit[u]; \
      all_branches += branches[u]; all_branches_hit += branches_hit[u] } \
    line_figure = percent(all_lines_hit, all_lines); \
    branch_figure = percent(all_branches_hit, all_branches); \
    printf "%-10s %6d/%-6d %5.1f%% %6d/%-6d %5.1f%%\n", "rtl", all_lines_hit, all_lines, \
      line_figure, all_branches_hit, all_branches, branch_figure; \
    if (all_lines == 0) { print "coverage: no RTL line in the coverage data"; exit 1 } \
    if (line_figure < min || branch_figure < min) { \
      printf "coverage: RTL lines %.1f%% and branches %.1f%%, below the required %d%%\n", \
        line_figure, branch_figure, min; exit 1 } }

.PHONY: coverage

coverage:
	rm -rf $(COVERAGE_OUT)/data $(COVERAGE_OUT)/annotated
	@mkdir -p $(COVERAGE_OUT)/data
	ARX_COVERAGE_DIR=$(COVERAGE_OUT)/data $(MAKE) test-unit test-top BUILD=small \
	  BUILD_DIR=$(COVERAGE_DIR)/small VFLAGS_COMMON='$(COVERAGE_VFLAGS)'
	$(VERILATOR_COVERAGE) --write $(COVERAGE_OUT)/coverage.dat $(COVERAGE_OUT)/data/*.dat
	$(VERILATOR_COVERAGE) --write-info $(COVERAGE_OUT)/coverage.info $(COVERAGE_OUT)/coverage.dat
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_OUT)/annotated --annotate-min 1 \
	  $(COVERAGE_OUT)/coverage.dat
	awk -v min=$(COVERAGE_MIN) '$(COVERAGE_SUMMARY)' $(COVERAGE_OUT)/coverage.info
