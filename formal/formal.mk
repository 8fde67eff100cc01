# proofs of the add-compare-select step of the sequence detector, the sequencer and the commit of
# the register file
FORMAL_DIR ?= build/formal
SBY ?= sby
FORMAL_ACS_TASKS = step chain
FORMAL_SEQ_TASKS = order progress reach
FORMAL_CSR_TASKS = prove reach
FORMAL_OUT = $(abspath $(FORMAL_DIR))

.PHONY: formal-acs formal-seq formal-csr

# sby finds the files of its list from the folder it runs in
formal-acs:
	@mkdir -p $(FORMAL_OUT)
	set -e; cd formal; for task in $(FORMAL_ACS_TASKS); do \
	  $(TOOL_ENV) $(SBY) -f -d $(FORMAL_OUT)/acs_$$task arx_mlse_acs.sby $$task; \
	  grep -q '^PASS' $(FORMAL_OUT)/acs_$$task/status; \
	done

# a proof without the bound checker in its model would pass with nothing to prove
formal-seq:
	@mkdir -p $(FORMAL_OUT)
	set -e; cd formal; for task in $(FORMAL_SEQ_TASKS); do \
	  $(TOOL_ENV) $(SBY) -f -d $(FORMAL_OUT)/seq_$$task arx_seq.sby $$task; \
	  grep -q '^PASS' $(FORMAL_OUT)/seq_$$task/status; \
	  grep -q 'cell .check .*u_arx_seq_sva' $(FORMAL_OUT)/seq_$$task/model/design.il; \
	done

formal-csr:
	@mkdir -p $(FORMAL_OUT)
	set -e; cd formal; for task in $(FORMAL_CSR_TASKS); do \
	  $(TOOL_ENV) $(SBY) -f -d $(FORMAL_OUT)/csr_$$task arx_csr_commit.sby $$task; \
	  grep -q '^PASS' $(FORMAL_OUT)/csr_$$task/status; \
	  grep -q 'cell .check .commit_whole' $(FORMAL_OUT)/csr_$$task/model/design.il; \
	done
