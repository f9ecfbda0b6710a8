# Return stack proof

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl rtl/mbp_pkg.sv rtl/mbp_ras.sv formal/mbp_ras_fv.sv --top mbp_ras_fv
prep -top mbp_ras_fv
memory_map
opt_clean

[files]
rtl/mbp_pkg.sv rtl/mbp_pkg.sv
rtl/mbp_assert.svh rtl/mbp_assert.svh
rtl/mbp_ras.sv rtl/mbp_ras.sv
formal/mbp_ras_fv.sv formal/mbp_ras_fv.sv
