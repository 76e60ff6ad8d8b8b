# Line, branch and cover-point coverage of the RTL, measured in Verilator

COVERAGE_LISTS ?= dv/tests.txt
COVERAGE_JOBS ?= 2

.PHONY: coverage

# Every Verilator row of the lists, merged; fails below 90% lines or branches
coverage:
	$(PYTHON) dv/coverage.py $(addprefix --list ,$(COVERAGE_LISTS)) --build $(BUILD)/coverage --jobs $(COVERAGE_JOBS)
