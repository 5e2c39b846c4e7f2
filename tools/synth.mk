# Synthesis and timing at the ASAP7 slow corner

GATESYN_THREADS ?= 4
SYNTH_DIR := $(BUILD_DIR)/synth

# SYNTH_STAGES=1 keeps the inner stages of the run in stages/, which eqcheck reads
SYNTH_STAGES ?=

.PHONY: synth selftest-netlist

synth: synth-large

synth-%:
	@command -v $(GATESYN) > /dev/null || { echo "synth: gatesyn not found"; exit 1; }
	@test -n "$${FLOW_HOME:-}$${PLATFORM_DIR:-}" || { echo "synth: set FLOW_HOME or PLATFORM_DIR"; exit 1; }
	@mkdir -p $(SYNTH_DIR)/$*
	@rm -f $(SYNTH_DIR)/$*/summary.txt $(SYNTH_DIR)/$*/registers.tsv
	@echo "synth: gatesyn on the $* build, $(GATESYN_THREADS) threads, log in $(SYNTH_DIR)/$*/synth.log"
	@start=$$(date +%s); \
	nice -n 10 $(GATESYN) tools/synth.tcl $* $(SYNTH_DIR)/$* $(GATESYN_THREADS) \
	  $(if $(SYNTH_STAGES),$(SYNTH_DIR)/$*/stages) \
	  > $(SYNTH_DIR)/$*/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/$*/synth.log; echo "synth: $* FAILED"; exit 1; }; \
	echo "run time $$(( $$(date +%s) - start )) s" >> $(SYNTH_DIR)/$*/summary.txt
	@! grep -h "SDC-00[2-7]" $(SYNTH_DIR)/$*/synth.log || { echo "synth: a constraint was not applied"; exit 1; }
	@grep -h "\[FLOW-040\]" $(SYNTH_DIR)/$*/synth.log | sed 's/^Note: \[FLOW-040\] /layout estimate: /' \
	  >> $(SYNTH_DIR)/$*/summary.txt || { echo "synth: no layout estimate in the log"; exit 1; }
	@sed -n '/^build/,$$p' $(SYNTH_DIR)/$*/summary.txt
	@python3 tools/tmr_check.py $(SYNTH_DIR)/$*/registers.tsv $(SYNTH_DIR)/$*/cor_top.v | tee $(SYNTH_DIR)/$*/tmr.txt

# Checker and commit gate alone, for the self-test coverage run
selftest-netlist: $(SYNTH_DIR)/selftest/ck_gate.v

$(SYNTH_DIR)/selftest/ck_gate.v: rtl/ck/cor_checker.sv rtl/ck/cor_commit_gate.sv dv/unit/selftest/tb_selftest_cov_top.sv \
    dv/unit/selftest/cov.f syn/selftest_cov.sdc tools/synth_selftest.tcl
	@command -v $(GATESYN) > /dev/null || { echo "synth: gatesyn not found"; exit 1; }
	@test -n "$${FLOW_HOME:-}$${PLATFORM_DIR:-}" || { echo "synth: set FLOW_HOME or PLATFORM_DIR"; exit 1; }
	@mkdir -p $(SYNTH_DIR)/selftest
	@echo "synth: gatesyn on the checker and commit gate, log in $(SYNTH_DIR)/selftest/synth.log"
	@$(GATESYN) tools/synth_selftest.tcl $(SYNTH_DIR)/selftest $(GATESYN_THREADS) \
	  > $(SYNTH_DIR)/selftest/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/selftest/synth.log; echo "synth: checker and gate FAILED"; exit 1; }
	@! grep -h "SDC-00[2-7]" $(SYNTH_DIR)/selftest/synth.log || { echo "synth: a constraint was not applied"; exit 1; }
	@cat $(SYNTH_DIR)/selftest/results.rpt
