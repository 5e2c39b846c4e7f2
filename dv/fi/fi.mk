# Fault injection

FI_OUT ?= build/fi
FI_SEED ?= 20261
FI_JOBS ?= $(JOBS)
# The full campaign takes every core of the machine, and FI_FULL_LIMIT=N runs only its first N
# batches. Results stay under FI_OUT, so a second call runs only the batches without one.
FI_FULL_JOBS ?= $(shell nproc 2> /dev/null || echo 2)
FI_FULL_LIMIT ?= 0
# Wall-clock seconds per run of the full campaign. It runs at a low priority on a shared machine,
# where a run of one CPU second can wait minutes, and a run at the limit is run again anyway.
FI_FULL_RUN_TIMEOUT ?= 1800
FI_PYTHON ?= python3

# Programs per campaign, chosen for sub-word store traffic, device accesses and refills
FI_SMOKE_PROGRAMS ?= load_store rand_large_1 pipe_split_bus
FI_SMOKE_SMALL_PROGRAMS ?= load_store rand_small_1
FI_DIRECTED_PROGRAMS := fi_branch_store fi_serial_store load_store div_replay randiss_large_3
FI_CI_PROGRAMS ?= load_store mem_same_bundle store_drain_split mac_chain dsp_acc mul_div rand_large_1 rand_large_2 \
	randiss_large_3 ext_fence_i exc_branch retry_divide pipe_split_bus
FI_FULL_PROGRAMS ?= $(filter-out $(FI_FULL_LEFT_OUT) $(FI_FULL_SKIP),$(call tests_for_build,large)) \
	$(foreach seed,$(TESTS_SEEDS),rand_large_$(seed) randiss_large_$(seed))

# Programs of the large build whose stimulus the injection runs cannot replay. The campaign
# refuses such a program and checks that each one listed here has such stimulus.
FI_LEFT_OUT_INTERRUPT := irq_basic irq_nest irq_split irq_divide hwloop_irq irq_mismatch irq_device irq_divide_ack \
	irq_divide_handler irq_divide_tight irq_divide_split irq_divide_device irq_divide_clear irq_divide_user \
	irq_divide_device_first irq_divide_yield irq_divide_yield_slow
FI_LEFT_OUT_DMA := dma_mailbox dma_shared dma_store_race dma_byte_race cov_bank_dma_age cov_bank_scrub rand_large_9 \
	randdma_large_1
FI_LEFT_OUT_DEBUG := dbg_run dbg_break dbg_loop dbg_mismatch dbg_user_csr dbg_split_withhold dbg_ebreak device_loop_stop \
	dbg_step_divide dbg_break_divide_irq dbg_halt_divide_yield
FI_LEFT_OUT_RESET := reset_core_drain reset_core_rmw reset_core_device reset_core_narrow reset_core_refill \
	reset_bus_apb reset_bus_dma reset_bus_device reset_bus_store reset_bus_refill reset_bus_narrow reset_dbg_run \
	reset_dbg_halt reset_dbg_device safety_machine_check safety_acc_uncorr reset_bus_apb_edges reset_bus_apb_hold
FI_LEFT_OUT_FLIP := ecc_meet ecc_uncorrectable safety_counters safety_clear_order safety_rf_upset \
	safety_icache_parity safety_fetch_flag device_rf_upset dtcm_row_replay dtcm_row_fifo dtcm_uncorr_replay \
	dtcm_uncorr_fifo dtcm_uncorr_once rf_uncorr_bypass randpipe_large_3 randpipe_large_4 split_divide_replay \
	split_divide_upset upset_behind_serial
FI_LEFT_OUT_FORCE := device_shadow hwloop_mismatch safety_repair_count repair_minstret repair_minstret_main \
	selftest_repair selftest_stuck_compare selftest_stuck_gate selftest_stuck_cause selftest_stuck_epc \
	selftest_stuck_csr selftest_stuck_btb cov_replay_limit cov_resume_pc
FI_FULL_LEFT_OUT := $(FI_LEFT_OUT_INTERRUPT) $(FI_LEFT_OUT_DMA) $(FI_LEFT_OUT_DEBUG) $(FI_LEFT_OUT_RESET) \
	$(FI_LEFT_OUT_FLIP) $(FI_LEFT_OUT_FORCE)

# Leave out the steering-force program, whose forces come from marker words that the campaign
# cannot see, the large build's known failures in every mode or in mandatory mode, which the campaign runs, and the programs whose flow or
# results depend on the timing that a replay changes (listed in doc/known_issues.rst)
# phase_core_write and phase_window select other modes with stores of their own, which the
# campaign cannot hold in mandatory mode.
FI_FULL_SKIP ?= phase_steer_force window_fault window_access_fault device_store_error device_error_divide selftest_run \
	selftest_period0 	phase_core_write phase_window \
	$(shell awk '/^[^\#]/ && NF >= 3 && ($$3 == "*" || $$3 == "mand") && ($$2 == "*" || ("," $$2 ",") ~ /,large,/) { print $$1 }' \
		dv/tests/known_fail.txt)

.PHONY: fi-build fi-smoke fi-directed fi-ci fi-full

# Injection harness of one build, with public access to every clocked variable only
define fi_build_rules
$(FI_OUT)/$(1)/flops.vlt: $(filter %.sv %.svh %.v,$(shell cat rtl/cor_$(1).f $(filter %.f,$(shell cat rtl/cor_$(1).f 2>/dev/null)) 2>/dev/null)) dv/fi/fi_flops.py
	@echo "fi: listing the flops of the $(1) build"
	@mkdir -p $(FI_OUT)/$(1)/json
	@$(VERILATOR) --json-only --top-module cor_top +define+COR_RAM_HOOKS -Wno-fatal rtl/lint/cor_lint.vlt \
		-f rtl/cor_$(1).f --Mdir $(FI_OUT)/$(1)/json
	@$(FI_PYTHON) dv/fi/fi_flops.py $(FI_OUT)/$(1)/json/Vcor_top.tree.json --exclude-module fakeram7 \
		--vlt $$@ --list $(FI_OUT)/$(1)/flop_vars.txt

$(FI_OUT)/$(1)/flops.txt: $(FI_OUT)/$(1)/flops.vlt $(TB_SOURCES) $(TB_CXX_SOURCES) $(TB_HEADERS)
	@echo "fi: building the $(1) injection harness"
	@$$(MAKE) --no-print-directory BUILD=$(1) TB_OUT=$(FI_OUT)/tb_$(1) TB_EXTRA=$(FI_OUT)/$(1)/flops.vlt tb-build \
	  > $(FI_OUT)/tb_$(1).log 2>&1 || { cat $(FI_OUT)/tb_$(1).log; exit 1; }
	@$(FI_OUT)/tb_$(1)/Vtb_top +elf=none +fi_flops=$$@

fi-build-$(1): $(FI_OUT)/$(1)/flops.txt
endef

$(foreach build,large small,$(eval $(call fi_build_rules,$(build))))

fi-build: fi-build-large

# Campaigns in mandatory mode, on the large build unless named
fi_campaign = $(FI_PYTHON) dv/fi/campaign.py --harness $(FI_OUT)/tb_$(1)/Vtb_top --flops $(FI_OUT)/$(1)/flops.txt \
	--elf-dir $(TESTS_BUILD)/$(tests_slots_$(1)) --seed $(FI_SEED) --jobs $(FI_JOBS)
fi_elfs = $(addprefix $(TESTS_BUILD)/$(tests_slots_$(1))/,$(addsuffix .elf,$(2)))

fi-smoke: fi-build-large fi-build-small $(call fi_elfs,large,$(FI_SMOKE_PROGRAMS) $(FI_DIRECTED_PROGRAMS)) \
		$(call fi_elfs,small,$(FI_SMOKE_SMALL_PROGRAMS))
	@status=0; \
	$(call fi_campaign,large) --allowance smoke --programs "$(FI_SMOKE_PROGRAMS)" --out-dir $(FI_OUT)/smoke/large \
		--pipeline 100 --regfile 20 --tcm 20 --batch-size 20 || status=1; \
	$(call fi_campaign,small) --allowance smoke --programs "$(FI_SMOKE_SMALL_PROGRAMS)" --out-dir $(FI_OUT)/smoke/small \
		--pipeline 60 --regfile 20 --tcm 20 --batch-size 20 || status=1; \
	$(FI_PYTHON) dv/fi/directed.py --harness $(FI_OUT)/tb_large/Vtb_top --elf-dir $(TESTS_BUILD)/8 \
		--out-dir $(FI_OUT)/directed || status=1; \
	if [ $$status = 0 ]; then echo "fi-smoke: PASS"; else echo "fi-smoke: FAIL"; fi; exit $$status

# Directed upsets for the mission corner cases, also run by fi-smoke
fi-directed: fi-build-large $(call fi_elfs,large,$(FI_DIRECTED_PROGRAMS))
	$(FI_PYTHON) dv/fi/directed.py --harness $(FI_OUT)/tb_large/Vtb_top --elf-dir $(TESTS_BUILD)/8 \
		--out-dir $(FI_OUT)/directed

fi-ci: fi-build-large $(call fi_elfs,large,$(FI_CI_PROGRAMS))
	$(call fi_campaign,large) --allowance ci --programs "$(FI_CI_PROGRAMS)" --out-dir $(FI_OUT)/ci \
		--pipeline 800 --regfile 100 --tcm 100 --batch-size 40

fi-full: fi-build-large $(call fi_elfs,large,$(FI_FULL_PROGRAMS))
	$(call fi_campaign,large) --allowance full --programs "$(FI_FULL_PROGRAMS)" --left-out "$(FI_FULL_LEFT_OUT)" \
		--out-dir $(FI_OUT)/full \
		--pipeline 20000 --regfile 2000 --tcm 2000 --batch-size 100 --jobs $(FI_FULL_JOBS) --limit $(FI_FULL_LIMIT) \
		--run-timeout $(FI_FULL_RUN_TIMEOUT) --batch-timeout $$(( 100 * $(FI_FULL_RUN_TIMEOUT) ))

# Upsets of split divide bundles in either group, with the replay target
.PHONY: fi-div-replay
fi-div-replay: fi-build-large $(TESTS_BUILD)/8/div_replay.elf
	$(FI_PYTHON) dv/fi/div_replay.py --harness $(FI_OUT)/tb_large/Vtb_top --flops $(FI_OUT)/large/flops.txt \
		--tree $(FI_OUT)/large/json/Vcor_top.tree.json --elf $(TESTS_BUILD)/8/div_replay.elf \
		--out-dir $(FI_OUT)/div_replay --jobs $(FI_JOBS)
