dv/checks/mbp_ras_checks.sv
dv/checks/mbp_ras_bind.sv
