dv/hdr/checkers/dpl_hdr_cover.sv
dv/hdr/checkers/dpl_hdr_axi_checker.sv
dv/hdr/checkers/dpl_hdr_fe_checker.sv
dv/checkers/dpl_geom_check_checker.sv
dv/hdr/checkers/dpl_hdr_motion_checker.sv
dv/hdr/checkers/dpl_hdr_norm_checker.sv
dv/hdr/checkers/dpl_hdr_out_checker.sv
dv/hdr/checkers/dpl_hdr_rd_checker.sv
dv/hdr/checkers/dpl_hdr_reg_checker.sv
dv/hdr/checkers/dpl_hdr_top_checker.sv
dv/hdr/checkers/dpl_hdr_update_checker.sv
dv/hdr/checkers/dpl_hdr_wr_checker.sv
dv/hdr/checkers/dpl_hdr_rd_credit_checker.sv
dv/hdr/checkers/dpl_hdr_wr_burst_checker.sv
dv/hdr/checkers/dpl_hdr_barrier_checker.sv
dv/checkers/dpl_fifo_checker.sv
