// Merge-point table checks bound into the unit

bind mbp_mpt mbp_mpt_checks u_mpt_checks (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .valid_q     (valid_q),
    .gen_q       (gen_q),
    .insert_write(insert_write),
    .insert_set  (insert_set),
    .insert_way  (insert_way),
    .enq_i       (enq_i),
    .enq_ready_i (enq_ready_i),
    .enq_idx_i   (enq_idx_i),
    .retire_i    (retire_i),
    .used_q      (used_q),
    .rec_q       (rec_q),
    .cand_q      (cand_q),
    .check       (check),
    .alloc       (alloc),
    .alloc_taken (alloc_taken),
    .list_target (list_target),
    .target_live (target_live),
    .outcome     (outcome),
    .update_ok   (update_ok)
);
