# Color-polarization demosaic reference model

CPD_MODEL_BUILD ?= $(or $(BUILD),build)/cpd/model
CPD_MODEL_SOURCES := dv/cpd/model/cpd_model.cpp dv/cpd/model/cpd_frontend.cpp
CPD_MODEL_DEPENDS := $(CPD_MODEL_SOURCES) dv/cpd/model/cpd_model.h sw/dpl_cpd_regs.h
CPD_MODEL_CXX := g++ -O2 -std=c++17 -Wall -Wextra

.PHONY: cpd-model-selftest cpd-model-dump cpd-model-check

$(CPD_MODEL_BUILD)/cpd_model_selftest: dv/cpd/model/cpd_model_selftest.cpp $(CPD_MODEL_DEPENDS)
	@mkdir -p $(CPD_MODEL_BUILD)
	$(CPD_MODEL_CXX) $(CPD_MODEL_SOURCES) dv/cpd/model/cpd_model_selftest.cpp -o $@

$(CPD_MODEL_BUILD)/cpd_model_dump: dv/cpd/model/cpd_model_dump.cpp $(CPD_MODEL_DEPENDS)
	@mkdir -p $(CPD_MODEL_BUILD)
	$(CPD_MODEL_CXX) $(CPD_MODEL_SOURCES) dv/cpd/model/cpd_model_dump.cpp -o $@

cpd-model-selftest: $(CPD_MODEL_BUILD)/cpd_model_selftest
	$(CPD_MODEL_BUILD)/cpd_model_selftest

cpd-model-dump: $(CPD_MODEL_BUILD)/cpd_model_dump

# The NumPy check is a prerequisite, so a missing script stops the target
cpd-model-check: $(CPD_MODEL_BUILD)/cpd_model_selftest $(CPD_MODEL_BUILD)/cpd_model_dump dv/cpd/model/check_cpd.py
	@echo "cpd-model-check: self-test of the reference model"
	$(CPD_MODEL_BUILD)/cpd_model_selftest
	@echo "cpd-model-check: bilinear and superpixel Stokes against NumPy and SciPy"
	python3 dv/cpd/model/check_cpd.py --dump $(CPD_MODEL_BUILD)/cpd_model_dump
