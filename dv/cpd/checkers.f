dv/cpd/checkers/dpl_cpd_interp_checker.sv
dv/cpd/checkers/dpl_cpd_stokes_checker.sv
dv/cpd/checkers/dpl_cpd_fe_checker.sv
dv/checkers/dpl_geom_check_checker.sv
dv/cpd/checkers/dpl_cpd_reg_checker.sv
dv/cpd/checkers/dpl_cpd_win_checker.sv
dv/cpd/checkers/dpl_cpd_cover.sv
dv/checkers/dpl_fifo_checker.sv
dv/cpd/checkers/dpl_cpd_out_checker.sv
dv/cpd/checkers/dpl_cpd_top_checker.sv
