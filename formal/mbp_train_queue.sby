# Training queue proofs

[tasks]
safety check safety_setup
progress check progress_setup
progress_limit check limit_setup
progress_quiet check quiet_setup
safety_reach reach safety_setup
progress_reach reach progress_setup
progress_limit_reach reach limit_setup
progress_quiet_reach reach quiet_setup
kept check kept_setup
kept_reach reach kept_setup

[options]
check: mode bmc
reach: mode cover
safety_setup: depth 8
progress_setup: depth 10
limit_setup: depth 11
quiet_setup: depth 12
kept_setup: depth 10

[engines]
smtbmc bitwuzla

[script]
safety_setup: read_slang --no-implicit-memories -DSYNTHESIS -I rtl rtl/mbp_pkg.sv rtl/mbp_train_pkg.sv rtl/mbp_train_queue.sv formal/mbp_train_queue_fv.sv --top mbp_train_queue_fv -G GiveUpLevel=2
kept_setup: read_slang --no-implicit-memories -DSYNTHESIS -I rtl rtl/mbp_pkg.sv rtl/mbp_train_pkg.sv rtl/mbp_train_queue.sv formal/mbp_train_queue_fv.sv --top mbp_train_queue_fv -G GiveUpLevel=1 -G Kept=1
progress_setup: read_slang --no-implicit-memories -DSYNTHESIS -I rtl rtl/mbp_pkg.sv rtl/mbp_train_pkg.sv rtl/mbp_train_queue.sv formal/mbp_train_queue_fv.sv --top mbp_train_queue_fv -G Fair=1 -G ApplyBound=4 -G WriteBound=4 -G StarveLimit=0 -G GiveUpLevel=4
limit_setup: read_slang --no-implicit-memories -DSYNTHESIS -I rtl rtl/mbp_pkg.sv rtl/mbp_train_pkg.sv rtl/mbp_train_queue.sv formal/mbp_train_queue_fv.sv --top mbp_train_queue_fv -G Fair=1 -G ApplyBound=6 -G WriteBound=6 -G StarveLimit=2 -G GiveUpLevel=4
quiet_setup: read_slang --no-implicit-memories -DSYNTHESIS -I rtl rtl/mbp_pkg.sv rtl/mbp_train_pkg.sv rtl/mbp_train_queue.sv formal/mbp_train_queue_fv.sv --top mbp_train_queue_fv -G Fair=1 -G ApplyBound=6 -G WriteBound=6 -G Quiet=1 -G GiveUpLevel=4
prep -top mbp_train_queue_fv
memory_map
opt_clean

[files]
rtl/mbp_pkg.sv rtl/mbp_pkg.sv
rtl/mbp_train_pkg.sv rtl/mbp_train_pkg.sv
rtl/mbp_train_queue.sv rtl/mbp_train_queue.sv
rtl/mbp_assert.svh rtl/mbp_assert.svh
formal/mbp_train_queue_fv.sv formal/mbp_train_queue_fv.sv
