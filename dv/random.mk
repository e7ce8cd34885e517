# Seeded random configurations of the testbench

N ?= 200
RSEED ?= 1
RANDOM_SHORT_COUNT ?= 48
RANDOM_SHORT_SEED ?= 7

.PHONY: random random-short

# Draw N configurations over the harness's whole option space
random: harness
	python3 dv/tests/random_configs.py --count $(N) --seed $(RSEED) --jobs $(JOBS) --binary obj_dir/Vdpl_tb

# A fixed draw of short configurations for make test
random-short: harness
	python3 dv/tests/random_configs.py --count $(RANDOM_SHORT_COUNT) --seed $(RANDOM_SHORT_SEED) --mode short \
	  --jobs $(JOBS) --binary obj_dir/Vdpl_tb --logs $(BUILD)/random-short
