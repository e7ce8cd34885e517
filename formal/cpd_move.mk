# Demosaic equivalence before and after its shared modules

# The last revision with the demosaic's own geometry checker and AXI4-Lite port
CPD_MOVE_REV ?= 336c098
CPD_MOVE_DIR := $(or $(BUILD),build)/formal/cpd_move
CPD_MOVE_JOBS ?= $(or $(JOBS),4)

.PHONY: cpd-move-equiv

# Prove dpl_cpd_top at CPD_MOVE_REV equal to the work tree with eqy, unchanged
# modules kept as black boxes; anything but a pass fails
cpd-move-equiv:
	@echo "cpd-move-equiv: proving dpl_cpd_top at $(CPD_MOVE_REV) equal to the work tree"
	sh formal/cpd_move_equiv.sh $(CPD_MOVE_REV) $(CPD_MOVE_DIR) $(CPD_MOVE_JOBS)
