rtl/dpl_hdr_norm_lane.v
rtl/dpl_hdr_norm.v
