rtl/dpl_hdr_out.v
