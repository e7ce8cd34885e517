# Geometry checker against the pad_frame_reg reset mutant, unbounded
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I. dpl_geom_check.v dpl_geom_check_mutant.v cpd_mutant_geom.sv --top cpd_mutant_geom
prep -top cpd_mutant_geom

[files]
dpl_cpd_defs.vh
dpl_geom_check.v
dpl_geom_check_mutant.v
cpd_mutant_geom.sv
