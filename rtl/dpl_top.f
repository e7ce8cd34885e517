+incdir+rtl
-f rtl/dpl_common.f
-f rtl/dpl_reg.f
-f rtl/dpl_fe.f
-f rtl/dpl_dms.f
-f rtl/dpl_cal.f
-f rtl/dpl_pol.f
-f rtl/dpl_map.f
-f rtl/dpl_sts.f
-f rtl/dpl_dma.f
rtl/dpl_top.v
