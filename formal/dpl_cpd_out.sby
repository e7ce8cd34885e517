[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: timeout 1200
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top dpl_cpd_out_formal dpl_cpd_defs.vh dpl_sram_1r1w.v dpl_fifo.v dpl_cpd_out.v dpl_cpd_out_checker.sv dpl_cpd_out_formal.sv
bmc: read_slang -D FORMAL -D FORMAL_BOUNDED --top dpl_cpd_out_formal dpl_cpd_defs.vh dpl_sram_1r1w.v dpl_fifo.v dpl_cpd_out.v dpl_cpd_out_checker.sv dpl_cpd_out_formal.sv
cover: read_slang -D FORMAL --top dpl_cpd_out_formal dpl_cpd_defs.vh dpl_sram_1r1w.v dpl_fifo.v dpl_cpd_out.v dpl_cpd_out_checker.sv dpl_cpd_out_formal.sv
prep -top dpl_cpd_out_formal

[files]
../rtl/dpl_cpd_defs.vh
../rtl/dpl_sram_1r1w.v
../rtl/dpl_fifo.v
../rtl/dpl_cpd_out.v
../dv/cpd/checkers/dpl_cpd_out_checker.sv
dpl_cpd_out_formal.sv
