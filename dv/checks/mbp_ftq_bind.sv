// FTQ checks bound into the unit

bind mbp_ftq mbp_ftq_checks #(
    .Depth(Depth)
) u_ftq_checks (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enq_fire      (enq_fire),
    .enq_i         (enq_i),
    .enq_idx_o     (enq_idx_o),
    .fetch_valid_o (fetch_valid_o),
    .fetch_fire    (fetch_fire),
    .fetch_o       (fetch_o),
    .retire_i      (retire_i),
    .cut           (cut),
    .commit_valid_o(commit_valid_o),
    .commit_ready_i(commit_ready_i),
    .commit_o      (commit_o),
    .squash_o      (squash_o),
    .pf_enq_o      (pf_enq_o),
    .enq_ptr_o     (enq_ptr_o),
    .fetch_ptr_o   (fetch_ptr_o),
    .fin_remove    (fin_remove),
    .fin_ptr       (fin_ptr),
    .wait_valid_q  (wait_valid_q),
    .wait_ptr_q    (wait_ptr_q),
    .upd_valid     (upd_valid),
    .upd_idx       (upd_idx),
    .reader_re     (reader_re),
    .full_q        (full_q),
    .last_valid_q  (last_valid_q),
    .last_done_q   (last_done_q),
    .enq_ptr_q     (enq_ptr_q),
    .fetch_ptr_q   (fetch_ptr_q),
    .commit_ptr_q  (commit_ptr_q),
    .train_ptr     (train_ptr)
);
