# Line, branch and cover-point coverage of the RTL, measured in Verilator

COVERAGE_LISTS ?= dv/tests.txt
COVERAGE_JOBS ?= $(shell nproc)

.PHONY: coverage

# Every Verilator row of the lists, run from one build per configuration, merged.
# Fails below 90% of all lines or of all branches, or on a cover point never hit.
coverage:
	$(PYTHON) dv/coverage.py $(addprefix --list ,$(COVERAGE_LISTS)) --build $(BUILD)/coverage \
	  --jobs $(COVERAGE_JOBS)
