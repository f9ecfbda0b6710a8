dv/checks/mbp_wpb_checks.sv
dv/checks/mbp_wpb_bind.sv
