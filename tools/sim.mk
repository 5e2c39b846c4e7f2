# Testbench under the four-state simulator, for the concurrent assertions

TB_SVA_OUT ?= $(TB_OUT)/sva

.PHONY: tb-sva-build tb-sva-run

# Build the same harness through the simulator's Verilator front end
tb-sva-build: $(TB_SVA_OUT)/Vtb_top

$(TB_SVA_OUT)/Vtb_top: $(TB_FILELIST) $(TB_SOURCES) $(TB_CXX_SOURCES) $(TB_HEADERS) $(filter %.sv %.svh %.v,$(shell cat $(TB_FILELIST) rtl/cor_rtl.f 2>/dev/null))
	@mkdir -p $(TB_SVA_OUT)
	poppy verilate $(TB_VERILATOR_ARGS) --Mdir $(TB_SVA_OUT)/obj -o ../Vtb_top --build -j $(BUILD_JOBS)

# Run one ELF in one mode
tb-sva-run: $(TB_SVA_OUT)/Vtb_top
	@test -n "$(ELF)" || { echo "FAIL: set ELF=program.elf"; exit 1; }
	$(TB_SVA_OUT)/Vtb_top +elf=$(ELF) +mode=$(TB_MODE) +seed=$(TB_SEED) \
		+max_cycles=$(TB_MAX_CYCLES) $(if $(TRACE),+trace=$(TRACE))

# Unit testbenches under the four-state simulator, for the assertions of their units
SVA_UNIT_OUT ?= $(BUILD_DIR)/sva-unit
SVA_UNITS := commit lsu axi_slave axi_master

.PHONY: sva-units

sva-units: $(addprefix sva-unit-,$(SVA_UNITS))

sva-unit-%:
	@command -v poppy > /dev/null || { echo "sva-unit: poppy not found"; exit 1; }
	@echo "sva-unit: building $* in the simulator"
	@mkdir -p $(SVA_UNIT_OUT)/$*
	@poppy verilate $(call unit_vflags,$*) -f dv/unit/$*/files.f --top-module tb_$* \
	  --Mdir $(SVA_UNIT_OUT)/$*/obj -o ../sim --build -j $(BUILD_JOBS) \
	  > $(SVA_UNIT_OUT)/$*/build.log 2>&1 || { cat $(SVA_UNIT_OUT)/$*/build.log; exit 1; }
	@echo "sva-unit: running $*"
	@status=0; $(SVA_UNIT_OUT)/$*/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  > $(SVA_UNIT_OUT)/$*/run.log 2>&1 || status=$$?; \
	tail -3 $(SVA_UNIT_OUT)/$*/run.log; \
	if [ $$status != 0 ] || ! grep -q "TEST PASSED" $(SVA_UNIT_OUT)/$*/run.log; then \
	  echo "sva-unit: $* FAILED with exit code $$status, see $(SVA_UNIT_OUT)/$*/run.log"; exit 1; \
	fi
