# Registered proofs

# A proof names its proof file (FILE) and, for a file with several tasks, the
# task (TASK). It passes only when every assertion of the task is proved.
PROOFS :=

PROOFS += ras
ras_FILE := formal/mbp_ras.sby
ras_TASK :=

PROOFS += wpb
wpb_FILE := formal/mbp_wpb.sby
wpb_TASK :=

PROOFS += ulist_safety
ulist_safety_FILE := formal/mbp_mpt_ulist.sby
ulist_safety_TASK := safety

PROOFS += ulist_progress
ulist_progress_FILE := formal/mbp_mpt_ulist.sby
ulist_progress_TASK := progress

PROOFS += train_queue_safety
train_queue_safety_FILE := formal/mbp_train_queue.sby
train_queue_safety_TASK := safety

PROOFS += train_queue_progress
train_queue_progress_FILE := formal/mbp_train_queue.sby
train_queue_progress_TASK := progress

PROOFS += train_queue_progress_limit
train_queue_progress_limit_FILE := formal/mbp_train_queue.sby
train_queue_progress_limit_TASK := progress_limit

PROOFS += train_queue_progress_quiet
train_queue_progress_quiet_FILE := formal/mbp_train_queue.sby
train_queue_progress_quiet_TASK := progress_quiet

PROOFS += train_queue_safety_reach
train_queue_safety_reach_FILE := formal/mbp_train_queue.sby
train_queue_safety_reach_TASK := safety_reach

PROOFS += train_queue_progress_reach
train_queue_progress_reach_FILE := formal/mbp_train_queue.sby
train_queue_progress_reach_TASK := progress_reach

PROOFS += train_queue_progress_limit_reach
train_queue_progress_limit_reach_FILE := formal/mbp_train_queue.sby
train_queue_progress_limit_reach_TASK := progress_limit_reach

PROOFS += train_queue_progress_quiet_reach
train_queue_progress_quiet_reach_FILE := formal/mbp_train_queue.sby
train_queue_progress_quiet_reach_TASK := progress_quiet_reach

PROOFS += train_queue_kept
train_queue_kept_FILE := formal/mbp_train_queue.sby
train_queue_kept_TASK := kept

PROOFS += train_queue_kept_reach
train_queue_kept_reach_FILE := formal/mbp_train_queue.sby
train_queue_kept_reach_TASK := kept_reach

PROOFS += ftq_safety
ftq_safety_FILE := formal/mbp_ftq.sby
ftq_safety_TASK := safety

PROOFS += ftq_progress
ftq_progress_FILE := formal/mbp_ftq.sby
ftq_progress_TASK := progress

PROOFS += pf
pf_FILE := formal/mbp_pf.sby
pf_TASK :=

# Proofs that fail or stay undecided for a known reason. Each runs, is
# reported, and does not fail the formal target.
FORMAL_KNOWN_FAIL :=
