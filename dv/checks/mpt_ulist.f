dv/checks/mbp_mpt_ulist_checks.sv
dv/checks/mbp_mpt_ulist_bind.sv
