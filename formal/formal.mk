# proof of the add-compare-select step of the sequence detector
FORMAL_DIR ?= build/formal
SBY ?= sby
FORMAL_ACS_TASKS = step chain
FORMAL_OUT = $(abspath $(FORMAL_DIR))

.PHONY: formal-acs

# sby finds the files of its list from the folder it runs in
formal-acs:
	@mkdir -p $(FORMAL_OUT)
	set -e; cd formal; for task in $(FORMAL_ACS_TASKS); do \
	  $(TOOL_ENV) $(SBY) -f -d $(FORMAL_OUT)/acs_$$task arx_mlse_acs.sby $$task; \
	  grep -q '^PASS' $(FORMAL_OUT)/acs_$$task/status; \
	done
