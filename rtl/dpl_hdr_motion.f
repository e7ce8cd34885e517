rtl/dpl_hdr_motion.v
