+incdir+rtl
-f rtl/dpl_common.f
rtl/dpl_cpd_reg.v
rtl/dpl_cpd_fe.v
rtl/dpl_cpd_win.v
rtl/dpl_cpd_interp.v
rtl/dpl_cpd_stokes.v
rtl/dpl_cpd_out.v
rtl/dpl_cpd_top.v
