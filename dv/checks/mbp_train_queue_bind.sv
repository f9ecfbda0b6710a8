// Training queue checks bound into the unit

bind mbp_train_queue mbp_train_queue_checks #(
    .Depth(Depth)
) u_queue_checks (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ins_valid_i  (ins_valid_i),
    .ins_drop_o   (ins_drop_o),
    .apply_valid_o(apply_valid_o),
    .give_up      (give_up),
    .valid_q      (valid_q),
    .state_q      (state_q),
    .chained_q    (chained_q),
    .succ_q       (succ_q),
    .superseded   (superseded),
    .bank_q       (bank_q),
    .hurry_read   (hurry_read),
    .older_q      (older_q),
    .hurry_write  (hurry_write),
    .wr_valid_o   (wr_valid_o),
    .plan_valid_q (plan_valid_q),
    .plan_idx_q   (plan_idx),
    .plan_bank_q  (plan_bank),
    .wplan_valid_q(wplan_valid_q),
    .wplan_idx_q  (wplan_idx_q)
);
