# RAM wrapper testbench, behavioural and mapped to the memory macros

.PHONY: sram-unit

sram-unit:
	@test -n "$(SIM_RUN)" || { echo "sram-unit: no simulator run command"; exit 1; }
	@echo "sram-unit: behavioural wrappers"
	$(SIM_RUN) rtl/dpl_sram_sp.v rtl/dpl_sram_1r1w.v dv/unit/dpl_sram_tb.sv --top dpl_sram_tb --seed $(SEED)
	@echo "sram-unit: wrappers mapped to the macro models"
	$(SIM_RUN) -DDPL_ASAP7_MACROS -f syn/models.f rtl/dpl_sram_sp.v rtl/dpl_sram_1r1w.v \
	  dv/unit/dpl_sram_tb.sv --top dpl_sram_tb --seed $(SEED)
