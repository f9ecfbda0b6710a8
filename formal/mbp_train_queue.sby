# Training queue proofs

[tasks]
safety
progress
progress_limit
progress_quiet

[options]
mode bmc
safety: depth 8
progress: depth 10
progress_limit: depth 10
progress_quiet: depth 12

[engines]
smtbmc yices

[script]
safety: read_slang --no-implicit-memories -DSYNTHESIS -I rtl rtl/mbp_pkg.sv rtl/mbp_train_pkg.sv rtl/mbp_train_queue.sv formal/mbp_train_queue_fv.sv --top mbp_train_queue_fv
progress: read_slang --no-implicit-memories -DSYNTHESIS -I rtl rtl/mbp_pkg.sv rtl/mbp_train_pkg.sv rtl/mbp_train_queue.sv formal/mbp_train_queue_fv.sv --top mbp_train_queue_fv -G Fair=1 -G ApplyBound=4 -G WriteBound=4 -G StarveLimit=0
progress_limit: read_slang --no-implicit-memories -DSYNTHESIS -I rtl rtl/mbp_pkg.sv rtl/mbp_train_pkg.sv rtl/mbp_train_queue.sv formal/mbp_train_queue_fv.sv --top mbp_train_queue_fv -G Fair=1 -G ApplyBound=6 -G WriteBound=6 -G StarveLimit=2
progress_quiet: read_slang --no-implicit-memories -DSYNTHESIS -I rtl rtl/mbp_pkg.sv rtl/mbp_train_pkg.sv rtl/mbp_train_queue.sv formal/mbp_train_queue_fv.sv --top mbp_train_queue_fv -G Fair=1 -G ApplyBound=6 -G WriteBound=6 -G Quiet=1
prep -top mbp_train_queue_fv
memory_map
opt_clean

[files]
rtl/mbp_pkg.sv rtl/mbp_pkg.sv
rtl/mbp_train_pkg.sv rtl/mbp_train_pkg.sv
rtl/mbp_train_queue.sv rtl/mbp_train_queue.sv
rtl/mbp_assert.svh rtl/mbp_assert.svh
formal/mbp_train_queue_fv.sv formal/mbp_train_queue_fv.sv
