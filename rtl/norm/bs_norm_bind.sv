// Checker binding of bs_norm.
bind bs_norm bs_norm_sva u_norm_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .idle        (state == NORM_IDLE),
    .vec_valid   (vec.valid),
    .vec_beat    (vec.beat),
    .newton_check(rsq_stage[5] && !qsum_zero),
    .newton_prod (newton_prod),
    .rec_valid   (rec.valid),
    .rec_beat    (rec.beat)
);
