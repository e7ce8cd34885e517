rtl/dpl_dma_slot.v
rtl/dpl_dma_wr.v
rtl/dpl_dma.v
