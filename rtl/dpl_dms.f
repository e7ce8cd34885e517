rtl/dpl_dms_lbuf.v
rtl/dpl_dms_kernel.v
rtl/dpl_dms_edge.v
rtl/dpl_dms.v
