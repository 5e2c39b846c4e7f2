# Stuck-at lane faults: re-pairing on the large build, the fatal fault on the small build

FAULT_PROGRAM_LARGE ?= repair_mix
FAULT_PROGRAM_SMALL ?= alu_rv32i

.PHONY: test-faults

test-faults: $(TESTS_BUILD)/8/$(FAULT_PROGRAM_LARGE).elf $(TESTS_BUILD)/4/$(FAULT_PROGRAM_SMALL).elf
	$(MAKE) --no-print-directory BUILD=large TB_OUT=$(TB_ROOT_OUT)/large tb-build
	$(MAKE) --no-print-directory BUILD=small TB_OUT=$(TB_ROOT_OUT)/small tb-build
	SEED=$(TB_SEED) dv/tb/run_faults.sh repair $(TB_ROOT_OUT)/large/Vtb_top \
		$(TESTS_BUILD)/8/$(FAULT_PROGRAM_LARGE).elf
	SEED=$(TB_SEED) dv/tb/run_faults.sh fatal $(TB_ROOT_OUT)/small/Vtb_top \
		$(TESTS_BUILD)/4/$(FAULT_PROGRAM_SMALL).elf
