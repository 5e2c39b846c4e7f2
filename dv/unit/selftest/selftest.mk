# Checker self-test: programs with the self-test running, and its stuck-at coverage

SELFTEST_VENV ?= $(BUILD_DIR)/venv
SELFTEST_FAULTS ?= 1000
SELFTEST_TESTS ?= 1712
SELFTEST_PATTERNS := $(BUILD_DIR)/unit/selftest/patterns.txt

.PHONY: selftest-top selftest-coverage

# Programs of the large build in every mode, with the self-test every 40 cycles
selftest-top: tests-large
	@$(MAKE) --no-print-directory tb-build BUILD=large
	@dv/unit/selftest/run_programs.sh build/tb/large/Vtb_top build/tests/8

# Patterns of the unit testbench against the checker and gate synthesized alone (outside CI)
selftest-coverage: selftest-netlist test-unit-selftest
	@test -x $(SELFTEST_VENV)/bin/python || { echo "coverage: no $(SELFTEST_VENV), make it with python3 -m venv $(SELFTEST_VENV) and install kyupy into it"; exit 1; }
	@$(SELFTEST_VENV)/bin/python -c "import kyupy" || { echo "coverage: kyupy missing in $(SELFTEST_VENV)"; exit 1; }
	@echo "coverage: writing the patterns of the unit testbench's clean sweeps"
	@$(BUILD_DIR)/unit/selftest/sim +dump=$(SELFTEST_PATTERNS) > $(BUILD_DIR)/unit/selftest/dump.log 2>&1 \
	  && grep -q "TEST PASSED" $(BUILD_DIR)/unit/selftest/dump.log \
	  || { tail -5 $(BUILD_DIR)/unit/selftest/dump.log; echo "coverage: pattern run FAILED"; exit 1; }
	@$(SELFTEST_VENV)/bin/python dv/unit/selftest/stuck_at.py $(SYNTH_DIR)/selftest/ck_gate.v \
	  $(SELFTEST_PATTERNS) --platform $${PLATFORM_DIR:-$$FLOW_HOME/platforms/asap7} \
	  --faults $(SELFTEST_FAULTS) --tests $(SELFTEST_TESTS)
