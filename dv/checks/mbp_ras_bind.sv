// Return stack checks bound into the unit

bind mbp_ras mbp_ras_checks u_ras_checks (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .flush_i  (flush_i),
    .upd_i    (upd_i),
    .restore_i(restore_i),
    .ckpt_o   (ckpt_o)
);
