# Mutant runs: every row of mutants/mutants.tsv is applied to its own copy of
# rtl/ and run against its test (mutants/run_mutants.sh); the lines that the
# draw passed over are proved equivalent (mutants/equiv_engine.sby). The
# unmutated benches are built first, as make test builds them, so that each
# test is seen to pass on the real RTL before its failure on a mutant counts
# (a pass in this build's make test logs, newer than the bench, is reused).
# MUTANTS="C01 D02" runs only those rows.
MUTANT_TABLE := mutants/mutants.tsv
SBY ?= sby
MUTANT_TBS := $(sort $(shell awk -F'\t' '$$0 !~ /^\#/ && NF >= 8 {print $$6}' $(MUTANT_TABLE)))
# Exactly the bench build of the Makefile (its C++ optimisation and coverage counters), one
# Verilator job per row: rows build side by side, MUTANT_JOBS at a time, since one large
# generated file takes most of a bench's compile time and leaves a second job idle.
MUTANT_VL_CMD := $(VERILATOR) $(VL_TB_FLAGS) $(COV_FLAGS) -j 1
MUTANT_JOBS ?= $(NPROC)

.PHONY: mutants
mutants:
	@for tool in python3 $(SBY) yosys-abc; do \
	  command -v $$tool > /dev/null || { echo "MUTANTS-FAIL: $$tool not found"; exit 1; }; \
	done
	@$(MAKE) -k -j$(MUTANT_JOBS) tb-builds BUILD_TBS="$(MUTANT_TBS)" VL_JOBS=1 || true
	@BASE_BUILD=$(BUILD) VL_CMD="$(MUTANT_VL_CMD)" PASSED_OVER=mutants/passed_over.tsv \
	  MUTANT_JOBS=$(MUTANT_JOBS) \
	  bash mutants/run_mutants.sh $(MUTANT_TABLE) $(BUILD)/mutants $(MUTANTS)
