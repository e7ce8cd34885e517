[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 1200
prove: depth 8
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -G ROOM_HELD=1 --single-unit --top dpl_hdr_barrier_formal dpl_hdr_barrier_formal.sv dpl_sram_1r1w.v dpl_fifo.v dpl_skid.v dpl_axil_port.v dpl_hdr_burst.v dpl_hdr_wr.v dpl_hdr_reg_set.v dpl_hdr_reg.v dpl_hdr_wr_burst_checker.sv dpl_hdr_barrier_checker.sv
prep -top dpl_hdr_barrier_formal
memory_map
opt -fast
opt_clean

[files]
../rtl/dpl_hdr_defs.vh
../rtl/dpl_hdr_regs.vh
../rtl/dpl_sram_1r1w.v
../rtl/dpl_fifo.v
../rtl/dpl_skid.v
../rtl/dpl_axil_port.v
../rtl/dpl_hdr_burst.v
../rtl/dpl_hdr_wr.v
../rtl/dpl_hdr_reg_set.v
../rtl/dpl_hdr_reg.v
../dv/hdr/checkers/dpl_hdr_wr_burst_checker.sv
../dv/hdr/checkers/dpl_hdr_barrier_checker.sv
dpl_hdr_barrier_formal.sv
