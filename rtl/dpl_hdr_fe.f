rtl/dpl_hdr_fe_cond.v
rtl/dpl_hdr_fe_frame.v
rtl/dpl_hdr_fe.v
