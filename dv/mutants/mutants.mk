# Mutant runs, included by the Makefile

PYTHON ?= python3
BUILD ?= build

# Catching tests of the units whose own tests pass, where a unit's mutants join, and the
# top-level rows that catch faults no unit test can see (M61, and the streamed MUL rows)
MUTANT_TESTS ?= ^(unit-(expand|expand-stream|plan|seq|modmul|ntt-l8|ntt-2p16|lanes|bconv|spad|dma|cmd|cmd-regs|pwr)|top-red-stream_unkeyed|top-red-mul_capacity)$$
MUTANT_JOBS ?= 4
# Regular expression on the ids of the proofs to run, all of them by default
PROOF_IDS ?=

.PHONY: mutants mutants-proofs

# Fails on an unwaived survivor, a run that ends with no failure of the test's own
# (a stop at the runner's limits included), a mutant that does not build, or an
# unmodified tree that does not build or pass a catching test
mutants:
	$(PYTHON) dv/mutants/run.py --tests '$(MUTANT_TESTS)' --jobs $(MUTANT_JOBS) \
	  --build $(BUILD)/mutants --results $(BUILD)/mutants-results.tsv --passed $(BUILD)/tests

# Equivalence proofs of the survivors listed in equivalent.txt
mutants-proofs:
	$(PYTHON) dv/mutants/prove.py --build $(BUILD)/mutant-proofs --ids '$(PROOF_IDS)'
