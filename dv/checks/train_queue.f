dv/checks/mbp_train_queue_checks.sv
dv/checks/mbp_train_queue_bind.sv
