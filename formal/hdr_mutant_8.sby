# Geometry checker against the row_last_reg reset mutant, unbounded
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -I. dpl_geom_check.v dpl_geom_check_mutant.v hdr_mutant_8.sv --top hdr_mutant_8
prep -top hdr_mutant_8

[files]
dpl_hdr_defs.vh
dpl_geom_check.v
dpl_geom_check_mutant.v
hdr_mutant_8.sv
