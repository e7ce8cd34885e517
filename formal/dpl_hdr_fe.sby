[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 1200
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --single-unit --top dpl_hdr_fe_formal dpl_hdr_fe_formal.sv dpl_skid.v dpl_geom_check.v dpl_hdr_fe_cond.v dpl_hdr_fe_frame.v dpl_hdr_fe.v
prep -top dpl_hdr_fe_formal
memory_map
opt -fast
opt_clean

[files]
../rtl/dpl_hdr_defs.vh
../rtl/dpl_hdr_regs.vh
../rtl/dpl_skid.v
../rtl/dpl_geom_check.v
../rtl/dpl_hdr_fe_cond.v
../rtl/dpl_hdr_fe_frame.v
../rtl/dpl_hdr_fe.v
dpl_hdr_fe_formal.sv
