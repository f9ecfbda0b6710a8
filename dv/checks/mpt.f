dv/checks/mbp_mpt_checks.sv
dv/checks/mbp_mpt_bind.sv
