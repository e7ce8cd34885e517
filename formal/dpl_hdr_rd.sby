[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: timeout 1200
prove: depth 8
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -G WHOLE=1 --single-unit --top dpl_hdr_rd_formal dpl_hdr_rd_formal.sv dpl_sram_1r1w.v dpl_fifo.v dpl_hdr_burst.v dpl_hdr_rd.v dpl_hdr_rd_credit_checker.sv
bmc: read_slang -D FORMAL -D FORMAL_BOUNDED -G BEATS_W=3 --single-unit --top dpl_hdr_rd_formal dpl_hdr_rd_formal.sv dpl_sram_1r1w.v dpl_fifo.v dpl_hdr_burst.v dpl_hdr_rd.v dpl_hdr_rd_credit_checker.sv
cover: read_slang -D FORMAL --single-unit --top dpl_hdr_rd_formal dpl_hdr_rd_formal.sv dpl_sram_1r1w.v dpl_fifo.v dpl_hdr_burst.v dpl_hdr_rd.v dpl_hdr_rd_credit_checker.sv
prep -top dpl_hdr_rd_formal
memory_map
opt -fast
opt_clean

[files]
../rtl/dpl_hdr_defs.vh
../rtl/dpl_sram_1r1w.v
../rtl/dpl_fifo.v
../rtl/dpl_hdr_burst.v
../rtl/dpl_hdr_rd.v
../dv/hdr/checkers/dpl_hdr_rd_credit_checker.sv
dpl_hdr_rd_formal.sv
