rtl/dpl_sts_pos.v
rtl/dpl_sts_acc.v
rtl/dpl_sts_read.v
rtl/dpl_sts.v
