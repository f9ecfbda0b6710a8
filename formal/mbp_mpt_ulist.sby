# Update list proofs

[tasks]
safety
progress

[options]
mode prove
safety: depth 4
progress: depth 20

[engines]
smtbmc yices

[script]
safety: read_slang -DSYNTHESIS -I rtl rtl/mbp_pkg.sv rtl/mbp_mpt_ulist.sv formal/mbp_mpt_ulist_fv.sv --top mbp_mpt_ulist_fv
progress: read_slang -DSYNTHESIS -I rtl rtl/mbp_pkg.sv rtl/mbp_mpt_ulist.sv formal/mbp_mpt_ulist_fv.sv --top mbp_mpt_ulist_fv -G Fair=1
prep -top mbp_mpt_ulist_fv
memory_map
opt_clean

[files]
rtl/mbp_pkg.sv rtl/mbp_pkg.sv
rtl/mbp_assert.svh rtl/mbp_assert.svh
rtl/mbp_mpt_ulist.sv rtl/mbp_mpt_ulist.sv
formal/mbp_mpt_ulist_fv.sv formal/mbp_mpt_ulist_fv.sv
