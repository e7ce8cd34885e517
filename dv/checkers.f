dv/checkers/dpl_fe_checker.sv
dv/checkers/dpl_cal_checker.sv
dv/checkers/dpl_dma_checker.sv
dv/checkers/dpl_dms_checker.sv
dv/checkers/dpl_fifo_checker.sv
dv/checkers/dpl_map_checker.sv
dv/checkers/dpl_pol_checker.sv
dv/checkers/dpl_reg_checker.sv
dv/checkers/dpl_top_checker.sv
dv/checkers/dpl_cover.sv
dv/checkers/dpl_sts_checker.sv
