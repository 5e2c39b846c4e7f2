# Layout by laypnr on the stock OpenROAD flow, after gatesyn

LAYPNR ?= laypnr
PNR_BUILD := p2
PNR_THREADS ?= 3
PNR_DIR := $(BUILD_DIR)/pnr/$(PNR_BUILD)
PNR_RESULTS = $(abspath $(PNR_DIR))/results/asap7/cor_$(PNR_BUILD)/base
PNR_REPORTS = $(abspath $(PNR_DIR))/reports/asap7/cor_$(PNR_BUILD)/base
PNR_NETLIST := $(SYNTH_DIR)/$(PNR_BUILD)/cor_top.v

# The stock flow takes the synthesized netlist and constraints as its own synthesis results, and
# make gets both with -o, because the flow would otherwise run its synthesis again on each call.
pnr_flow = nice -n 10 $(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile \
  DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(abspath $(PNR_DIR)) \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_THREADS) \
  SYNTH_NETLIST_FILES=$(PNR_RESULTS)/1_2_yosys.v \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-layout pnr-check

pnr:
	@$(MAKE) --no-print-directory synth-$(PNR_BUILD) SYNTH_STAGES=1 GATESYN_THREADS=$(PNR_THREADS)
	@$(MAKE) --no-print-directory pnr-layout

# Lay out the last netlist of synth-p2
pnr-layout:
	@command -v $(LAYPNR) > /dev/null || { echo "pnr: laypnr not found"; exit 1; }
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: set FLOW_HOME to the OpenROAD flow"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST), run make synth-$(PNR_BUILD)"; exit 1; }
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_RESULTS)
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp syn/cor_top.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr: laypnr on the $(PNR_BUILD) build, $(PNR_THREADS) threads, log in $(PNR_DIR)/flow.log"
	@start=$$(date +%s); \
	$(pnr_flow) finish > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/flow.log; echo "pnr: layout FAILED"; exit 1; }; \
	echo "run time $$(( $$(date +%s) - start )) s" > $(PNR_DIR)/run_time.txt
	@$(MAKE) --no-print-directory pnr-check

# Read the sign-off reports of the last layout
pnr-check:
	@python3 pnr/check_reports.py --reports $(PNR_REPORTS) --results $(PNR_RESULTS) | tee $(PNR_DIR)/summary.txt

# Routed netlist against the RTL, in two proofs
# The routed netlist is proved equal to the synthesized one register by register, and the
# synthesized netlist equal to the RTL with the stages of its run as hints. One job of the
# routed netlist against the RTL ended twice without an answer, once after 65 minutes and once
# at its two-hour budget.
GATESYN_REF_LIBS = $(foreach macro,fakeram7_2048x39 fakeram7_256x256 fakeram7_128x64,--lib $$FLOW_HOME/platforms/asap7/lib/NLDM/$(macro).lib)
EQ_DIR := $(BUILD_DIR)/eq/$(PNR_BUILD)
EQ_LIBS = asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeram7_2048x39.lib fakeram7_256x256.lib fakeram7_128x64.lib
EQ_THREADS ?= $(PNR_THREADS)
EQ_ROUTED = $(PNR_RESULTS)/6_final.v
EQ_SYNTH = $(SYNTH_DIR)/$(PNR_BUILD)/cor_top.v

# Job lines shared by both proofs
eq_common = \
  echo "verilog_design1_top: 'cor_top'"; \
  echo "verilog_design2_top: 'cor_top'"; \
  printf "liberty_files: ["; separator=""; for lib in $(EQ_LIBS); do \
    printf "%s'%s'" "$$separator" "$$FLOW_HOME/platforms/asap7/lib/NLDM/$$lib"; separator=", "; done; echo "]"; \
  echo "clock: ['clk_i']"; \
  echo "threads: $(EQ_THREADS)"; \
  echo "report_json: 'report.json'"; \
  echo "log_file: 'eqcheck.log'"

# Run one job in its folder; only exit 0 passes
eq_run = cd $(EQ_DIR)/$(1) && start=$$(date +%s) && status=0 && \
  { nice -n 10 eqcheck --config job.yaml > run.out 2>&1 || status=$$?; } && \
  echo "exit $$status after $$(( $$(date +%s) - start )) s" >> run.out && grep "Verdict\|^exit" run.out && \
  if [ $$status != 0 ]; then echo "eqcheck: $(1) NOT PROVED (exit $$status)"; exit 1; fi

.PHONY: pnr-eqcheck

# eqcheck refuses inputs in its working folder and paths through links, so each job runs in the
# real folder with every input one folder below. Self-test reads past the end of a table give x
# in the reference, so an x there may take any value (golden_x: dont_care). The three resets are
# held for eight cycles, twice what the synchronizers need, because without a reset the check
# found no relation between the registers.
pnr-eqcheck:
	@command -v eqcheck > /dev/null || { echo "eqcheck: eqcheck not found"; exit 1; }
	@test -f $(EQ_ROUTED) || { echo "eqcheck: no routed netlist $(EQ_ROUTED), run make pnr"; exit 1; }
	@test -f $(EQ_SYNTH) -a -d $(SYNTH_DIR)/$(PNR_BUILD)/stages || { echo "eqcheck: no synthesis stages, run make pnr"; exit 1; }
	@test $(EQ_SYNTH) -ot $(EQ_ROUTED) || { echo "eqcheck: $(EQ_SYNTH) is newer than the layout, run make pnr"; exit 1; }
	@rm -rf $(EQ_DIR)
	@mkdir -p $(EQ_DIR)/layout/in $(EQ_DIR)/rtl/in
	@cp $(EQ_SYNTH) $(EQ_DIR)/layout/in/synth.v
	@cp $(EQ_ROUTED) $(EQ_DIR)/layout/in/routed.v
	@{ echo "input_paths: ['in/synth.v', 'in/routed.v']"; $(eq_common); \
	  echo "registers: paired"; \
	  echo "budget_wall_s: 3600"; } > $(EQ_DIR)/layout/job.yaml
	@echo "eqcheck: routed netlist against the synthesized one, $(EQ_THREADS) threads, log in $(EQ_DIR)/layout"
	@$(call eq_run,layout)
	@echo "eqcheck: writing the reference of the $(PNR_BUILD) build"
	@$(GATESYN) ref --top cor_top $(GATESYN_REF_LIBS) -o $(EQ_DIR)/rtl/in/ref.v --findings $(EQ_DIR)/rtl/in/ref.found \
	  -f rtl/cor_$(PNR_BUILD)_syn.f > $(EQ_DIR)/rtl/ref.log 2>&1 || { tail -20 $(EQ_DIR)/rtl/ref.log; exit 1; }
	@cp $(EQ_SYNTH) $(EQ_DIR)/rtl/in/net.v
	@cp -r $(SYNTH_DIR)/$(PNR_BUILD)/stages $(EQ_DIR)/rtl/in/stages
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  $(eq_common); \
	  echo "mode: replace"; \
	  echo "golden_x: dont_care"; \
	  echo "coarse_cells: true"; \
	  echo "reset: {rst_ni: 0, bus_rst_ni: 0, dbg_rst_ni: 0}"; \
	  echo "reset_cycles: 8"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: 7200"; } > $(EQ_DIR)/rtl/job.yaml
	@echo "eqcheck: synthesized netlist against the RTL, $(EQ_THREADS) threads, log in $(EQ_DIR)/rtl"
	@$(call eq_run,rtl)
	@echo "eqcheck: the routed netlist equals the RTL"
