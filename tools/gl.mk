# Gate-level runs of a synthesized netlist in Poppy

POPPY ?= poppy
GL_NETLIST = $(SYNTH_DIR)/$(GL_BUILD)/cor_top.v
GL_CELLS = $$FLOW_HOME/platforms/asap7/verilog/stdcell
GL_FILES = $(GL_OUT)/$(GL_BUILD)/files.f

.PHONY: gl-reset gl-test gl-files

# Kit cell models without timing, the macro models and the netlist of make synth
gl-files:
	@command -v $(POPPY) > /dev/null || { echo "gl: poppy not found"; exit 1; }
	@test -n "$${FLOW_HOME:-}" || { echo "gl: set FLOW_HOME to find the ASAP7 cell models"; exit 1; }
	@test -f $(GL_NETLIST) || { echo "gl: no netlist $(GL_NETLIST), run make synth-$(GL_BUILD)"; exit 1; }
	@mkdir -p $(GL_OUT)/$(GL_BUILD)
	@{ echo "-nospecify"; echo "--timescale 1ns/1ps"; \
	  ls $(GL_CELLS)/asap7sc7p5t_*_RVT_*.v $(GL_CELLS)/empty.v; \
	  echo dv/gl/gl_pkg.sv; echo dv/gl/gl_rams.sv; echo $(GL_NETLIST); echo dv/gl/tb_gl.sv; } > $(GL_FILES)

# Reset from unknown values, with every control output checked
gl-reset: gl-files
	@echo "gl: $(GL_BUILD) netlist from unknown values through reset, log in $(GL_OUT)/$(GL_BUILD)/reset.log"
	@nice -n 10 $(POPPY) sim -f $(GL_FILES) --top tb_gl --threads 1 +test=reset \
	  > $(GL_OUT)/$(GL_BUILD)/reset.log 2>&1 || { tail -20 $(GL_OUT)/$(GL_BUILD)/reset.log; echo "gl: reset FAILED"; exit 1; }
	@grep "^gl:" $(GL_OUT)/$(GL_BUILD)/reset.log
	@grep -q "^gl: TEST PASSED" $(GL_OUT)/$(GL_BUILD)/reset.log

# One program on the netlist, compared with the model at its end
gl-test: gl-files gl-image
	@echo "gl: $(GL_PROGRAM) on the $(GL_BUILD) netlist, log in $(GL_IMAGE_DIR)/run.log"
	@nice -n 10 $(POPPY) sim -f $(GL_FILES) --top tb_gl --threads 1 +test=program +image_dir=$(GL_IMAGE_DIR) \
	  > $(GL_IMAGE_DIR)/run.log 2>&1 || { tail -20 $(GL_IMAGE_DIR)/run.log; echo "gl: $(GL_PROGRAM) FAILED"; exit 1; }
	@grep "^gl:" $(GL_IMAGE_DIR)/run.log
	@grep -q "^gl: TEST PASSED" $(GL_IMAGE_DIR)/run.log
