rtl/dpl_hdr_burst.v
rtl/dpl_hdr_rd.v
