// Wrong-path buffer checks bound into the unit

bind mbp_wpb mbp_wpb_checks u_wpb_checks (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush_i),
    .live_q       (live_q),
    .start_new    (start_new),
    .merge        (merge),
    .wrong_count_q(wrong_count_q),
    .insert_o     (insert_o)
);
