# Mutation testing

MUTANTS_PYTHON ?= python3
MUTANTS_PARALLEL ?= 2

# Units whose rows run, each added once its own tests pass
MUTANTS_UNITS ?= commit decoder fetch lane lsu regfile secded sys top

.PHONY: mutants mutants-baseline

# Every row of the listed units, which must be killed or waived
mutants:
	$(MUTANTS_PYTHON) dv/mutants/run.py --check --parallel $(MUTANTS_PARALLEL) --jobs $(BUILD_JOBS) \
	  $(addprefix --unit ,$(MUTANTS_UNITS))

# Unchanged copies of each named test, to show that they pass before any fault
mutants-baseline:
	$(MUTANTS_PYTHON) dv/mutants/run.py --check --parallel $(MUTANTS_PARALLEL) --jobs $(BUILD_JOBS) \
	  $(addprefix --baseline ,$(sort $(shell awk -F'\t' '/^m[0-9]/ { print $$9 }' dv/mutants/mutants.tsv))) \
	  --unit none
