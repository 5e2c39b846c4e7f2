# Gate-level runs: TCM images and expected state from the reference model

GL_BUILD ?= large
GL_PROGRAM ?= mul_div
GL_MODE ?= mand
GL_OUT := $(BUILD_DIR)/gl
GL_IMAGE := $(GL_OUT)/gl_image
GL_ELF = $(TESTS_BUILD)/$(tests_slots_$(GL_BUILD))/$(GL_PROGRAM).elf
GL_IMAGE_DIR = $(GL_OUT)/$(GL_BUILD)/$(GL_PROGRAM)

$(GL_IMAGE): dv/gl/gl_image.cc $(MODEL_SOURCES) $(TB_HEADERS)
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O1 -Wall -Wextra -Idv/model -o $@ dv/gl/gl_image.cc $(filter-out dv/model/run_model.cc,$(MODEL_SOURCES))

.PHONY: gl-image

# Images of one program for one build
gl-image: $(GL_IMAGE) $(GL_ELF)
	@rm -rf $(GL_IMAGE_DIR)
	@mkdir -p $(GL_IMAGE_DIR)
	@$(GL_IMAGE) --build=$(GL_BUILD) --mode=$(GL_MODE) $(GL_ELF) $(GL_IMAGE_DIR)
