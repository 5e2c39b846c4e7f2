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
