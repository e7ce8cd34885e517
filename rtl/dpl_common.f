rtl/dpl_sram_sp.v
rtl/dpl_sram_1r1w.v
rtl/dpl_fifo.v
rtl/dpl_skid.v
