rtl/dpl_map_lane.v
rtl/dpl_map_tone.v
rtl/dpl_map_color.v
rtl/dpl_map_pack.v
rtl/dpl_map.v
