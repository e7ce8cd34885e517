# Geometry checker against the pad_frame_next mutant at a disable, unbounded,
# with the register block's enable timing proved in its own task
[tasks]
prove
cover
enable

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
enable: mode prove
enable: depth 4

[engines]
smtbmc yices

[script]
prove: read_slang -I. dpl_geom_check.v dpl_geom_check_mutant.v cpd_mutant_geom.sv --top cpd_mutant_geom -G ROW=5
prove: prep -top cpd_mutant_geom
cover: read_slang -I. dpl_geom_check.v dpl_geom_check_mutant.v cpd_mutant_geom.sv --top cpd_mutant_geom -G ROW=5
cover: prep -top cpd_mutant_geom
enable: read_slang -I. dpl_axil_port.v dpl_cpd_reg_set.v dpl_cpd_reg.v cpd_mutant_5_enable.sv --top dpl_cpd_reg
enable: prep -top dpl_cpd_reg

[files]
dpl_cpd_defs.vh
dpl_cpd_regs.vh
dpl_geom_check.v
dpl_geom_check_mutant.v
cpd_mutant_geom.sv
dpl_axil_port.v
dpl_cpd_reg_set.v
dpl_cpd_reg.v
cpd_mutant_5_enable.sv
