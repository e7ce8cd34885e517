rtl/dpl_axil_port.v
rtl/dpl_geom_check.v
