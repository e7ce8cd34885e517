# Statistics accumulator against the p1_sof_reg reset mutant, unbounded
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang dpl_sts_acc.v dpl_sts_acc_mutant.v mutant_28.sv --top mutant_28
prep -top mutant_28

[files]
dpl_sts_acc.v
dpl_sts_acc_mutant.v
mutant_28.sv
