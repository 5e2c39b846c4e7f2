# Mutation testing

MUTANTS_PYTHON ?= python3
MUTANTS_PARALLEL ?= 2

# Wall-clock limits in seconds. The decoder testbench alone compiles for many minutes on a busy
# machine, and a limit reached is never a kill.
MUTANTS_BUILD_TIMEOUT ?= 3600
MUTANTS_RUN_TIMEOUT ?= 1200

# Units whose rows run, each added once its own tests pass
MUTANTS_UNITS ?= axi_master axi_slave commit decoder fetch irq lane lrw lsu mpu phase regfile safety secded sys top

.PHONY: mutants mutants-baseline

# Every row of the listed units, which must be killed or waived
mutants:
	$(MUTANTS_PYTHON) dv/mutants/run.py --check --parallel $(MUTANTS_PARALLEL) --jobs $(BUILD_JOBS) \
	  --build-timeout $(MUTANTS_BUILD_TIMEOUT) --run-timeout $(MUTANTS_RUN_TIMEOUT) \
	  $(addprefix --unit ,$(MUTANTS_UNITS))

# Unchanged copies of each named test, to show that they pass before any fault
mutants-baseline:
	$(MUTANTS_PYTHON) dv/mutants/run.py --check --parallel $(MUTANTS_PARALLEL) --jobs $(BUILD_JOBS) \
	  $(addprefix --baseline ,$(sort $(shell awk -F'\t' '/^m[0-9]/ { print $$9 }' dv/mutants/mutants.tsv))) \
	  --unit none
