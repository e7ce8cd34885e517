+incdir+rtl
-f rtl/dpl_common.f
-f rtl/dpl_shared.f
rtl/dpl_cpd_reg_set.v
rtl/dpl_cpd_reg.v
rtl/dpl_cpd_fe_cond.v
rtl/dpl_cpd_fe.v
rtl/dpl_cpd_win_lbuf.v
rtl/dpl_cpd_win.v
rtl/dpl_cpd_interp_column.v
rtl/dpl_cpd_interp_lane.v
rtl/dpl_cpd_interp.v
rtl/dpl_cpd_stokes_color.v
rtl/dpl_cpd_stokes.v
rtl/dpl_cpd_out.v
rtl/dpl_cpd_top.v
