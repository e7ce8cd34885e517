# Output unit against the behind_reg[1] reset mutant, unbounded, with the
# FIFOs cut to shared free values
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -I. dpl_fifo.v dpl_sram_1r1w.v dpl_hdr_out.v dpl_hdr_out_mutant.v hdr_mutant_30.sv --top hdr_mutant_30
hierarchy -top hdr_mutant_30
cutpoint dpl_hdr_out/u_fifo dpl_hdr_out_mutant/u_fifo
prep -top hdr_mutant_30

[files]
dpl_hdr_defs.vh
dpl_fifo.v
dpl_sram_1r1w.v
dpl_hdr_out.v
dpl_hdr_out_mutant.v
hdr_mutant_30.sv
