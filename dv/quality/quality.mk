# Demosaic quality figures and transpose check on the reference model

QUALITY_BUILD ?= $(BUILD)/quality
QUALITY_MODEL := $(shell grep -L 'int main' dv/model/*.cpp 2>/dev/null)
QUALITY_CXX := g++ -O2 -std=c++17 -Isw -Idv/model -Idv/tb -Idv/quality

.PHONY: dms-quality dms-transpose

$(QUALITY_BUILD)/dpl_quality: dv/quality/dpl_quality.cpp dv/quality/dms_symmetry.h dv/quality/dms_frame.h $(QUALITY_MODEL) \
    $(wildcard dv/model/*.h) dv/tb/tb_random.h sw/dpl_regs.h
	@test -n "$(QUALITY_MODEL)" || { echo "dms-quality: no reference model source in dv/model"; exit 1; }
	@mkdir -p $(QUALITY_BUILD)
	$(QUALITY_CXX) dv/quality/dpl_quality.cpp $(QUALITY_MODEL) -o $@

# RMS error of bilinear and edge modes on synthetic scenes, a measurement that fails only if it cannot run
dms-quality: $(QUALITY_BUILD)/dpl_quality
	$(QUALITY_BUILD)/dpl_quality --table --seed $(SEED)

# Model outputs of a square scene and of its transpose, in every demosaic mode
dms-transpose: $(QUALITY_BUILD)/dpl_quality
	@echo "dms-transpose: model with the ideal matrix, seed $(SEED)"
	$(QUALITY_BUILD)/dpl_quality --transpose --seed $(SEED)

test: dms-transpose
