rtl/dpl_reg_axil.v
rtl/dpl_reg_cfg.v
rtl/dpl_reg_table.v
rtl/dpl_reg_done.v
rtl/dpl_reg.v
