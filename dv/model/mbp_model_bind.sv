// Reference model binding

bind mbp_top mbp_model_check u_model_check (.*);
