# Prefetch unit proof

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl --empty-blackboxes rtl/mbp_pkg.sv formal/fakeregfile_128x64_cut.sv rtl/mbp_ram_1r1w.sv rtl/mbp_pf.sv formal/mbp_pf_fv.sv --top mbp_pf_fv
prep -top mbp_pf_fv
cutpoint -blackbox
setundef -undriven -anyseq
memory_map
opt_clean

[files]
rtl/mbp_pkg.sv rtl/mbp_pkg.sv
rtl/mbp_assert.svh rtl/mbp_assert.svh
rtl/mbp_ram_1r1w.sv rtl/mbp_ram_1r1w.sv
rtl/mbp_pf.sv rtl/mbp_pf.sv
formal/fakeregfile_128x64_cut.sv formal/fakeregfile_128x64_cut.sv
formal/mbp_pf_fv.sv formal/mbp_pf_fv.sv
