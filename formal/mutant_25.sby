# Front-end sequencer against the beat_last_reg reset mutant, unbounded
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
read_slang -I. dpl_fe_seq.v dpl_fe_seq_mutant.v mutant_25.sv --top mutant_25
prep -top mutant_25

[files]
dpl_defs.vh
dpl_fe_seq.v
dpl_fe_seq_mutant.v
mutant_25.sv
