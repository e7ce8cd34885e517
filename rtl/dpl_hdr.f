+incdir+rtl
-f rtl/dpl_common.f
-f rtl/dpl_shared.f
-f rtl/dpl_hdr_reg.f
-f rtl/dpl_hdr_fe.f
-f rtl/dpl_hdr_rd.f
-f rtl/dpl_hdr_norm.f
-f rtl/dpl_hdr_motion.f
-f rtl/dpl_hdr_update.f
-f rtl/dpl_hdr_wr.f
-f rtl/dpl_hdr_out.f
rtl/dpl_hdr_top.v
