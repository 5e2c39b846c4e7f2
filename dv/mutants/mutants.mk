# Mutation testing

MUTANTS_PYTHON ?= python3

# Rows in flight, about three for every four cores, and memory for the builds among them in GB,
# half of what the machine has. A top-level harness counts 2 GB and a unit 1 (see run.py).
MUTANTS_PARALLEL ?= $(shell echo $$(( ($(JOBS) * 3 + 3) / 4 )))
MUTANTS_MEMORY ?= $(shell awk '/^MemTotal:/ { half = int($$2 / 2097152); print (half > 2 ? half : 2) }' \
	/proc/meminfo 2> /dev/null || echo 8)

# Wall-clock limits in seconds. The decoder testbench alone compiles for many minutes on a busy
# machine, and a limit reached is never a kill.
MUTANTS_BUILD_TIMEOUT ?= 3600
MUTANTS_RUN_TIMEOUT ?= 1200

# Units whose rows run, each added once its own tests pass
MUTANTS_UNITS ?= axi_master axi_slave commit debug decoder div fetch hwloop icache irq lane lrw lsu lsu_device mpu phase regfile safety secded selftest sys top

.PHONY: mutants mutants-baseline

# Every row of the listed units, which must be killed or waived
mutants:
	$(MUTANTS_PYTHON) dv/mutants/run.py --check --parallel $(MUTANTS_PARALLEL) --jobs $(BUILD_JOBS) \
	  --memory $(MUTANTS_MEMORY) --build-timeout $(MUTANTS_BUILD_TIMEOUT) --run-timeout $(MUTANTS_RUN_TIMEOUT) \
	  $(addprefix --unit ,$(MUTANTS_UNITS))

# Unchanged copies of each named test, to show that they pass before any fault
mutants-baseline:
	$(MUTANTS_PYTHON) dv/mutants/run.py --check --parallel $(MUTANTS_PARALLEL) --jobs $(BUILD_JOBS) \
	  --memory $(MUTANTS_MEMORY) $(addprefix --baseline ,$(sort $(shell awk -F'\t' '/^m[0-9]/ { print $$9 }' dv/mutants/mutants.tsv))) \
	  --unit none
