rtl/dpl_hdr_recip.v
rtl/dpl_hdr_update_lane.v
rtl/dpl_hdr_update.v
