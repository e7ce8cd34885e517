# Write DMA unit testbench

DMA_UNIT_DIR := $(BUILD)/dma_unit
DMA_UNIT_BIN := $(DMA_UNIT_DIR)/Vdpl_dma
DMA_UNIT_RTL := $(shell cat rtl/dpl_common.f rtl/dpl_dma.f 2>/dev/null)
DMA_UNIT_CHECKERS := dv/checkers/dpl_dma_checker.sv dv/checkers/dpl_fifo_checker.sv \
  dv/checkers/dpl_dma_flight_checker.sv dv/checkers/dpl_dma_flight_bind.sv
DMA_UNIT_INPUTS := dv/unit/dpl_dma_tb.cpp dv/tb/tb_random.h rtl/dpl_defs.vh rtl/dpl_common.f rtl/dpl_dma.f \
  $(DMA_UNIT_RTL) $(DMA_UNIT_CHECKERS)
DMA_UNIT_FLAGS := --cc --exe --build -j 2 --top-module dpl_dma --assert -O2 \
  --x-initial unique --x-assign unique -Wno-fatal \
  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/tb" +incdir+rtl
DMA_UNIT_TIMEOUT ?= 600

# Cases as name:seed
DMA_UNIT_CASES ?= \
  ready:1 ready:2 bytes1:1 bytes2:1 bytes4:1 bytes4:2 wide:1 cross4k:1 cross4k:2 \
  slowmem:1 slowmem:2 headroom:1 abort:1 abort:2 abort:3 abort_narrow:1 abort_narrow:2 \
  empty:1 empty:2 age0:1 age1:1 age64:1 age255:1 reset:1 reset:2 reset:3

.PHONY: dma-unit dma-unit-build

dma-unit-build: $(DMA_UNIT_BIN)

$(DMA_UNIT_BIN): $(DMA_UNIT_INPUTS)
	@if [ -z "$(SIM_VERILATE)" ]; then \
	  echo "dma-unit: SIM_VERILATE is empty; the simulator's build command is not configured" >&2; \
	  exit 1; fi
	@echo "dma-unit: building $(DMA_UNIT_BIN)"
	@mkdir -p $(DMA_UNIT_DIR)
	$(SIM_VERILATE) $(DMA_UNIT_FLAGS) $(DMA_UNIT_RTL) $(DMA_UNIT_CHECKERS) \
	  $(CURDIR)/dv/unit/dpl_dma_tb.cpp -Mdir $(DMA_UNIT_DIR)/obj -o $(CURDIR)/$(DMA_UNIT_BIN)

# Run every case from random initial state and count the results
dma-unit: $(DMA_UNIT_BIN)
	@passed=0; failed=0; \
	for item in $(DMA_UNIT_CASES); do \
	  name=$${item%%:*}; seed=$${item##*:}; \
	  log=$(DMA_UNIT_DIR)/$$name-$$seed.log; \
	  echo "dma-unit: running $$name seed $$seed"; \
	  if timeout $(DMA_UNIT_TIMEOUT) $(DMA_UNIT_BIN) --case $$name --seed $$seed \
	      +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; then \
	    passed=$$((passed + 1)); tail -2 $$log | head -1; \
	  else \
	    failed=$$((failed + 1)); echo "dma-unit: $$name seed $$seed FAILED, log in $$log"; \
	    grep -m 5 -i 'error' $$log; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
