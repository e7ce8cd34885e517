[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: timeout 900
bmc: mode bmc
bmc: depth 21
cover: mode cover
cover: depth 21

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top dpl_dma_formal dpl_defs.vh dpl_sram_sp.v dpl_sram_1r1w.v dpl_fifo.v dpl_dma_slot.v dpl_dma_wr.v dpl_dma.v dpl_dma_flight_checker.sv dpl_dma_flight_bind.sv dpl_dma_formal.sv
bmc: read_slang -D FORMAL -D FORMAL_BOUNDED --top dpl_dma_formal dpl_defs.vh dpl_sram_sp.v dpl_sram_1r1w.v dpl_fifo.v dpl_dma_slot.v dpl_dma_wr.v dpl_dma.v dpl_dma_flight_checker.sv dpl_dma_flight_bind.sv dpl_dma_formal.sv
cover: read_slang -D FORMAL --top dpl_dma_formal dpl_defs.vh dpl_sram_sp.v dpl_sram_1r1w.v dpl_fifo.v dpl_dma_slot.v dpl_dma_wr.v dpl_dma.v dpl_dma_flight_checker.sv dpl_dma_flight_bind.sv dpl_dma_formal.sv
prep -top dpl_dma_formal

[files]
../rtl/dpl_defs.vh
../rtl/dpl_sram_sp.v
../rtl/dpl_sram_1r1w.v
../rtl/dpl_fifo.v
../rtl/dpl_dma_slot.v
../rtl/dpl_dma_wr.v
../rtl/dpl_dma.v
../dv/checkers/dpl_dma_flight_checker.sv
../dv/checkers/dpl_dma_flight_bind.sv
dpl_dma_formal.sv
