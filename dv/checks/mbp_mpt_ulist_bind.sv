// Update list checks bound into the unit

bind mbp_mpt_ulist mbp_mpt_ulist_checks u_ulist_checks (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush_i),
    .alloc_i      (alloc_i),
    .alloc_taken_o(alloc_taken_o),
    .target_o     (target_o),
    .target_live_i(target_live_i),
    .outcome_o    (outcome_o)
);
