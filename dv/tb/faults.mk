# Stuck-at lane faults: re-pairing on the 8-slot paired builds, the fatal fault on the others

FAULT_PROGRAM_LARGE ?= repair_mix
FAULT_PROGRAM_SMALL ?= alu_rv32i
FAULT_PROGRAM_DIVIDER ?= div_engines
FAULT_PROGRAM_COUNTERS ?= repair_counters

# Lanes whose pair is re-paired before the counters are read: a main and a shadow lane of a
# multiply pair and of an ALU pair
FAULT_COUNTER_CASES ?= 1:0:1 5:0:1 2:0:1 6:0:1

.PHONY: test-faults test-faults-divider

test-faults: tb-harness-large tb-harness-small tb-harness-p8 tb-harness-p2 \
		$(TESTS_BUILD)/8/$(FAULT_PROGRAM_LARGE).elf $(TESTS_BUILD)/4/$(FAULT_PROGRAM_SMALL).elf \
		$(TESTS_BUILD)/8/$(FAULT_PROGRAM_COUNTERS).elf $(TESTS_BUILD)/2/$(FAULT_PROGRAM_COUNTERS).elf
	@status=0; \
	echo "faults: stuck result bits on every lane of the large build"; \
	SEED=$(TB_SEED) dv/tb/run_faults.sh repair $(call tb_harness,large) \
		$(TESTS_BUILD)/8/$(FAULT_PROGRAM_LARGE).elf || status=1; \
	echo "faults: stuck result bits on the small build"; \
	SEED=$(TB_SEED) dv/tb/run_faults.sh fatal $(call tb_harness,small) \
		$(TESTS_BUILD)/4/$(FAULT_PROGRAM_SMALL).elf || status=1; \
	echo "faults: minstret and minstreth after re-pairing on the large build"; \
	FAULT_CASES="$(FAULT_COUNTER_CASES)" SEED=$(TB_SEED) dv/tb/run_faults.sh repair $(call tb_harness,large) \
		$(TESTS_BUILD)/8/$(FAULT_PROGRAM_COUNTERS).elf || status=1; \
	echo "faults: minstret and minstreth after re-pairing on the paired 8-slot build"; \
	FAULT_CASES="$(FAULT_COUNTER_CASES)" SEED=$(TB_SEED) dv/tb/run_faults.sh repair $(call tb_harness,p8) \
		$(TESTS_BUILD)/8/$(FAULT_PROGRAM_COUNTERS).elf || status=1; \
	echo "faults: the paired 2-slot build has one pair, so a stuck lane ends in the fatal fault"; \
	FAULT_LANES="0 1" SEED=$(TB_SEED) dv/tb/run_faults.sh fatal $(call tb_harness,p2) \
		$(TESTS_BUILD)/2/$(FAULT_PROGRAM_COUNTERS).elf || status=1; \
	if [ $$status != 0 ] && grep -Eq '^test-faults[[:space:]]' dv/tests/known_fail.txt; then \
	  echo "faults: known failure, listed in dv/tests/known_fail.txt"; status=0; \
	fi; \
	exit $$status
	@$(MAKE) --no-print-directory test-faults-divider

# A stuck divider engine on each multiply lane. The small build never splits a bundle, so its
# second engines stay idle and only the first ones are stuck.
test-faults-divider: tb-harness-large tb-harness-small $(TESTS_BUILD)/8/$(FAULT_PROGRAM_DIVIDER).elf \
		$(TESTS_BUILD)/4/$(FAULT_PROGRAM_DIVIDER).elf
	@status=0; \
	echo "faults: stuck divider engines of the large build"; \
	SEED=$(TB_SEED) dv/tb/run_faults.sh div-repair $(call tb_harness,large) \
		$(TESTS_BUILD)/8/$(FAULT_PROGRAM_DIVIDER).elf || status=1; \
	echo "faults: stuck divider engines of the small build"; \
	SEED=$(TB_SEED) DIV_ENGINES=0 dv/tb/run_faults.sh div-fatal $(call tb_harness,small) \
		$(TESTS_BUILD)/4/$(FAULT_PROGRAM_DIVIDER).elf || status=1; \
	if [ $$status != 0 ] && grep -Eq '^test-faults-divider[[:space:]]' dv/tests/known_fail.txt; then \
	  echo "faults: known failure, listed in dv/tests/known_fail.txt"; status=0; \
	fi; \
	exit $$status
