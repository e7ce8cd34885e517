# HDR merge and temporal denoiser reference model

HDR_MODEL_BUILD ?= $(or $(BUILD),build)/hdr/model
HDR_MODEL_SOURCES := dv/hdr/model/hdr_model.cpp dv/hdr/model/hdr_frontend.cpp
HDR_MODEL_DEPENDS := $(HDR_MODEL_SOURCES) dv/hdr/model/hdr_model.h sw/dpl_hdr_regs.h
HDR_MODEL_CXX := g++ -O2 -std=c++17 -Wall -Wextra

.PHONY: hdr-model-selftest hdr-model-dump hdr-model-check

$(HDR_MODEL_BUILD)/hdr_model_selftest: dv/hdr/model/hdr_model_selftest.cpp $(HDR_MODEL_DEPENDS)
	@mkdir -p $(HDR_MODEL_BUILD)
	$(HDR_MODEL_CXX) $(HDR_MODEL_SOURCES) dv/hdr/model/hdr_model_selftest.cpp -o $@

$(HDR_MODEL_BUILD)/hdr_model_dump: dv/hdr/model/hdr_model_dump.cpp $(HDR_MODEL_DEPENDS)
	@mkdir -p $(HDR_MODEL_BUILD)
	$(HDR_MODEL_CXX) $(HDR_MODEL_SOURCES) dv/hdr/model/hdr_model_dump.cpp -o $@

hdr-model-selftest: $(HDR_MODEL_BUILD)/hdr_model_selftest
	$(HDR_MODEL_BUILD)/hdr_model_selftest

hdr-model-dump: $(HDR_MODEL_BUILD)/hdr_model_dump

# The NumPy check is a prerequisite, so a missing script stops the target
hdr-model-check: $(HDR_MODEL_BUILD)/hdr_model_selftest $(HDR_MODEL_BUILD)/hdr_model_dump dv/hdr/model/check_hdr.py
	@echo "hdr-model-check: self-test of the reference model"
	$(HDR_MODEL_BUILD)/hdr_model_selftest
	@echo "hdr-model-check: merge and motion decisions against NumPy"
	python3 dv/hdr/model/check_hdr.py --dump $(HDR_MODEL_BUILD)/hdr_model_dump
