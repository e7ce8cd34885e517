# Statistics merging and forwarding proof, bounded at the bmc depth below
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 14
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang dpl_sts_acc.v dpl_sts_fwd.sv --top dpl_sts_fwd
prep -top dpl_sts_fwd

[files]
../rtl/dpl_sts_acc.v
dpl_sts_fwd.sv
