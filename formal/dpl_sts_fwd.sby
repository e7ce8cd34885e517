# Statistics merging and forwarding proof, unbounded by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
multiclock off

[engines]
smtbmc yices

[script]
read_slang dpl_sts_acc.v dpl_sts_fwd.sv --top dpl_sts_fwd
prep -top dpl_sts_fwd

[files]
../rtl/dpl_sts_acc.v
dpl_sts_fwd.sv
