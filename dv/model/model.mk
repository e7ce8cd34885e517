# Reference model self-test and independent checks

MODEL_BUILD ?= $(BUILD)/model
MODEL_LIB := $(shell grep -L 'int main' dv/model/*.cpp 2>/dev/null)
MODEL_CXX := g++ -O2 -std=c++17 -Isw -Idv/model

.PHONY: model-check

$(MODEL_BUILD)/model_selftest: $(MODEL_LIB) dv/model/model_selftest.cpp $(wildcard dv/model/*.h) sw/dpl_regs.h
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_LIB) dv/model/model_selftest.cpp -o $@

$(MODEL_BUILD)/model_dump: $(MODEL_LIB) dv/model/model_dump.cpp $(wildcard dv/model/*.h) sw/dpl_regs.h
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_LIB) dv/model/model_dump.cpp -o $@

model-check: $(MODEL_BUILD)/model_selftest $(MODEL_BUILD)/model_dump
	@echo "model-check: self-test of the reference model"
	$(MODEL_BUILD)/model_selftest
	@echo "model-check: bilinear demosaic and ideal Stokes against NumPy and SciPy"
	python3 dv/model/check_bilinear.py $(MODEL_BUILD)/model_dump --seed $(SEED)
	@echo "model-check: calibration grid against NumPy"
	python3 dv/model/check_cal.py $(MODEL_BUILD)/model_dump --seed $(SEED)
