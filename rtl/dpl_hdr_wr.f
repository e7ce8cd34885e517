rtl/dpl_hdr_wr.v
