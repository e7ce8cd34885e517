rtl/dpl_hdr_reg_set.v
rtl/dpl_hdr_reg.v
