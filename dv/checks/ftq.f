dv/checks/mbp_ftq_checks.sv
dv/checks/mbp_ftq_bind.sv
