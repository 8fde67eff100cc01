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
	  grep -q 'cell .check .copy_whole' $(FORMAL_OUT)/csr_$$task/model/design.il; \
	  grep -q 'cell .check .flush_refuses' $(FORMAL_OUT)/csr_$$task/model/design.il; \
	done

# equivalence of surviving mutant rows with the product, outside the formal target
EQY ?= eqy
FORMAL_EQUIV = m38 m44

# copy the file of one mutant row into a folder and apply the row there, with the runner's own rules
EQUIV_APPLY = import pathlib, shutil, sys; sys.path.insert(0, "scripts"); import run_mutants; \
  row = next(r for r in run_mutants.read_table(pathlib.Path("dv/mutants/mutants.tsv")) \
             if r["id"] == sys.argv[1].upper()); \
  gate = pathlib.Path(sys.argv[2]); (gate / row["file"]).parent.mkdir(parents=True, exist_ok=True); \
  shutil.copy(row["file"], gate / row["file"]); sys.exit(run_mutants.apply(gate, row)[0])

.PHONY: formal-equiv

formal-equiv: $(addprefix formal-equiv-,$(FORMAL_EQUIV))

# the configs read gold/rtl (the product) and gate/rtl (the mutated file) from the folder eqy runs in
formal-equiv-%:
	rm -rf $(FORMAL_OUT)/equiv_$*
	mkdir -p $(FORMAL_OUT)/equiv_$*/gold
	ln -s $(CURDIR)/rtl $(FORMAL_OUT)/equiv_$*/gold/rtl
	$(PYTHON) -c '$(EQUIV_APPLY)' $* $(FORMAL_OUT)/equiv_$*/gate
	cd $(FORMAL_OUT)/equiv_$* && $(TOOL_ENV) $(EQY) -j 1 $(CURDIR)/formal/equiv_$*.eqy -d run
	test -f $(FORMAL_OUT)/equiv_$*/run/PASS
