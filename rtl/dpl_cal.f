rtl/dpl_cal_recip.v
rtl/dpl_cal_knots.v
rtl/dpl_cal_coef.v
rtl/dpl_cal_segment.v
rtl/dpl_cal_step.v
rtl/dpl_cal_lane.v
rtl/dpl_cal.v
