# Line, branch and cover-point coverage

# Every unit testbench and top-level harness is built with the counters, and make test leaves
# their data in COVER_DATA. Set COVER_VFLAGS empty to build without them.
COVER_VFLAGS ?= --coverage-line --coverage-user
COVER_SOURCES ?= dv/cover/cor_cover.sv
COVER_OUT ?= $(BUILD_DIR)/cover
COVER_DATA ?= $(COVER_OUT)/data
COVER_PYTHON ?= python3
COVER_MIN ?= 90

# Models that make test runs without counters. The paired 8-slot harness reached no counter
# that the other builds missed, and the two core-level testbenches, which compile the whole
# large build, cost more with counters than any other model (doc/ci.rst).
COVER_SKIP_UNITS ?= irqcore privcore
COVER_SKIP_BUILDS ?= p8

cover_unit_flags = $(if $(filter $(1),$(COVER_SKIP_UNITS)),,$(COVER_VFLAGS))
cover_harness_flags = $(if $(filter $(BUILD),$(COVER_SKIP_BUILDS)),,$(COVER_VFLAGS) $(COVER_SOURCES))

# Harness runs write their counters here, one file per run
export COR_COVERAGE_DIR := $(CURDIR)/$(COVER_DATA)/top

.PHONY: coverage coverage-report coverage-clean

# Tests from empty data, then the figures
coverage: coverage-clean
	@$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target test
	@$(MAKE) --no-print-directory coverage-report

# Merge what make test left and check it against the targets
coverage-report:
	@echo "coverage: merging and checking $(COVER_DATA)"
	@status=0; \
	$(COVER_PYTHON) dv/cover/report.py --data $(COVER_DATA) --out $(COVER_OUT) --min $(COVER_MIN) \
	  --exclusions dv/cover/exclusions.txt --units "$(filter-out $(COVER_SKIP_UNITS),$(UNIT_TESTS))" \
	  --builds "$(filter-out $(COVER_SKIP_BUILDS),$(BUILDS))" \
	  --filelists "$(addprefix rtl/cor_,$(addsuffix .f,$(BUILDS)))" --points $(COVER_SOURCES) \
	  || status=$$?; \
	if [ $$status = 3 ] && grep -Eq '^coverage-report[[:space:]]' dv/tests/known_fail.txt; then \
	  echo "coverage: known failure, listed in dv/tests/known_fail.txt"; status=0; \
	fi; \
	exit $$status

coverage-clean:
	@rm -rf $(COVER_DATA) $(COVER_OUT)/merged.dat
