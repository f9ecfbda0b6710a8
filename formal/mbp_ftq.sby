# FTQ proofs

[tasks]
safety
progress

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
safety: read_slang -DSYNTHESIS -I rtl rtl/mbp_pkg.sv formal/mbp_ram_1r1w_cut.sv rtl/mbp_ftq_repair.sv rtl/mbp_ftq_reader.sv rtl/mbp_ftq.sv formal/mbp_ftq_fv.sv --top mbp_ftq_fv
progress: read_slang -DSYNTHESIS -I rtl rtl/mbp_pkg.sv formal/mbp_ram_1r1w_cut.sv rtl/mbp_ftq_repair.sv rtl/mbp_ftq_reader.sv rtl/mbp_ftq.sv formal/mbp_ftq_fv.sv --top mbp_ftq_fv -G Fair=1
prep -top mbp_ftq_fv
setundef -undriven -anyseq
memory_map
opt_clean

[files]
rtl/mbp_pkg.sv rtl/mbp_pkg.sv
rtl/mbp_assert.svh rtl/mbp_assert.svh
rtl/mbp_ftq_repair.sv rtl/mbp_ftq_repair.sv
rtl/mbp_ftq_reader.sv rtl/mbp_ftq_reader.sv
rtl/mbp_ftq.sv rtl/mbp_ftq.sv
formal/mbp_ram_1r1w_cut.sv formal/mbp_ram_1r1w_cut.sv
formal/mbp_ftq_fv.sv formal/mbp_ftq_fv.sv
