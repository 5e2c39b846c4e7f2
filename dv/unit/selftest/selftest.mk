# Checker self-test: programs with the self-test running, and its stuck-at coverage

SELFTEST_VENV ?= $(BUILD_DIR)/venv
SELFTEST_FAULTS ?= 1000
SELFTEST_TESTS ?= 1712
SELFTEST_PATTERNS := $(BUILD_DIR)/unit/selftest/patterns.txt

.PHONY: selftest-top selftest-coverage

# Programs of the large build in every mode, with the self-test every 40 cycles, on the
# harness that the large programs already run on
selftest-top: tb-harness-large $(call tests_elfs,large)
	@echo "selftest: programs with the self-test running"
	@dv/unit/selftest/run_programs.sh $(call tb_harness,large) $(TESTS_BUILD)/8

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
