# Wrong-path buffer proof

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I rtl rtl/mbp_pkg.sv formal/mbp_wpb_tags_cut.sv rtl/mbp_wpb.sv formal/mbp_wpb_fv.sv --top mbp_wpb_fv
prep -top mbp_wpb_fv
setundef -undriven -anyseq
memory_map
opt_clean

[files]
rtl/mbp_pkg.sv rtl/mbp_pkg.sv
rtl/mbp_assert.svh rtl/mbp_assert.svh
rtl/mbp_wpb.sv rtl/mbp_wpb.sv
formal/mbp_wpb_tags_cut.sv formal/mbp_wpb_tags_cut.sv
formal/mbp_wpb_fv.sv formal/mbp_wpb_fv.sv
