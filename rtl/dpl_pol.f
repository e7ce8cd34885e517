rtl/dpl_pol_delay.v
rtl/dpl_pol_recip_rom.v
rtl/dpl_pol_recip.v
rtl/dpl_pol_cordic_stage.v
rtl/dpl_pol_cordic.v
rtl/dpl_pol_lane.v
rtl/dpl_pol.v
