# Checker self-test: signature table, programs with the self-test running, and its stuck-at
# coverage

SELFTEST_VENV ?= $(BUILD_DIR)/venv
SELFTEST_FAULTS ?= 0
SELFTEST_PATTERNS := $(BUILD_DIR)/unit/selftest/patterns.txt
SELFTEST_REPORT := $(BUILD_DIR)/unit/selftest/coverage.txt
SELFTEST_UNDETECTED := $(BUILD_DIR)/unit/selftest/undetected.txt

# The unit testbench runs whole sequences, which take minutes at -O0
UNIT_OPT_selftest := -O1

.PHONY: selftest-table selftest-vectors selftest-top selftest-coverage

# Regenerate the signature table from the model and require the committed one
selftest-table:
	@echo "selftest: signature table against the model"
	@python3 dv/unit/selftest/gen_signatures.py --check --jobs $(BUILD_JOBS)

test-unit-selftest: selftest-table

# Regenerate the vectors of the pattern, expected-value and signature block testbench from the
# model and require the committed ones
test-unit-selftest_blocks: selftest-vectors

selftest-vectors:
	@echo "selftest: block vectors against the model"
	@python3 dv/unit/selftest/gen_signatures.py --vectors dv/tests/cases/selftest_vectors --check

# Programs of the large build in every mode, with the self-test every 40 cycles, on the
# harness that the large programs already run on
selftest-top: tb-harness-large $(call tests_elfs,large)
	@echo "selftest: programs with the self-test running"
	@dv/unit/selftest/run_programs.sh $(call tb_harness,large) $(TESTS_BUILD)/8

# Fault simulator in its own environment, installed from the pinned requirements
$(SELFTEST_VENV)/installed: dv/unit/selftest/requirements.txt
	@echo "coverage: installing kyupy into $(SELFTEST_VENV)"
	@python3 -m venv $(SELFTEST_VENV)
	@$(SELFTEST_VENV)/bin/pip install --quiet -r dv/unit/selftest/requirements.txt
	@touch $@

# Patterns of one clean round of the unit testbench against the checker and gate synthesized
# alone (outside CI). SELFTEST_FAULTS=N samples N fault classes instead of the whole list.
selftest-coverage: selftest-netlist test-unit-selftest $(SELFTEST_VENV)/installed
	@echo "coverage: writing the patterns of one clean round of the unit testbench"
	@$(BUILD_DIR)/unit/selftest/sim +dump=$(SELFTEST_PATTERNS) \
	  +verilator+coverage+file+$(BUILD_DIR)/unit/selftest/dump-coverage.dat > $(BUILD_DIR)/unit/selftest/dump.log 2>&1 \
	  && grep -q "TEST PASSED" $(BUILD_DIR)/unit/selftest/dump.log \
	  || { tail -5 $(BUILD_DIR)/unit/selftest/dump.log; echo "coverage: pattern run FAILED"; exit 1; }
	@$(SELFTEST_VENV)/bin/python dv/unit/selftest/stuck_at.py $(SYNTH_DIR)/selftest/ck_gate.v \
	  $(SELFTEST_PATTERNS) --platform $${PLATFORM_DIR:-$$FLOW_HOME/platforms/asap7} \
	  --faults $(SELFTEST_FAULTS) --jobs $(BUILD_JOBS) --report $(SELFTEST_REPORT) \
	  --undetected $(SELFTEST_UNDETECTED)
