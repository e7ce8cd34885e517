rtl/dpl_fe_seq.v
rtl/dpl_fe_cond.v
rtl/dpl_fe_match.v
rtl/dpl_fe_crop.v
rtl/dpl_fe_window.v
rtl/dpl_fe_dpc_lane.v
rtl/dpl_fe_dpc.v
rtl/dpl_fe.v
