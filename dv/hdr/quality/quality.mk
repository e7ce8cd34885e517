# HDR merge quality study on the reference model

HDR_QUALITY_BUILD ?= $(or $(BUILD),build)/hdr/quality
HDR_QUALITY_SOURCES := dv/hdr/quality/hdr_quality.cpp dv/hdr/model/hdr_model.cpp dv/hdr/model/hdr_frontend.cpp
HDR_QUALITY_CXX := g++ -O2 -std=c++17 -Wall -Wextra -Idv/hdr/model

.PHONY: hdr-quality

$(HDR_QUALITY_BUILD)/hdr_quality: $(HDR_QUALITY_SOURCES) dv/hdr/model/hdr_model.h sw/dpl_hdr_regs.h
	@mkdir -p $(HDR_QUALITY_BUILD)
	$(HDR_QUALITY_CXX) $(HDR_QUALITY_SOURCES) -o $@

# Convergence, noise reduction, saturation and motion tracking, failing on any missed bound
hdr-quality: $(HDR_QUALITY_BUILD)/hdr_quality
	$(HDR_QUALITY_BUILD)/hdr_quality --seed $(or $(SEED),1)
