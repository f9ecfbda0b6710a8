// Training queue checks bound into the unit

bind mbp_train_queue mbp_train_queue_checks #(
    .Depth(Depth)
) u_queue_checks (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ins_valid_i  (ins_valid_i),
    .ins_drop_o   (ins_drop_o),
    .apply_valid_o(apply_valid_o),
    .valid_q      (valid_q),
    .state_q      (state_q)
);
