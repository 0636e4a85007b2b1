// Checker bindings of bs_adm and its queues.
bind bs_adm bs_adm_sva u_adm_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (cand.valid),
    .in_tok_valid  (cand.tok_valid),
    .feed_valid    (feed_valid),
    .feed_tok_valid(feed_tok_valid),
    .hold_count    (hold_count),
    .grid_busy     (grid_busy),
    .evt           (evt),
    .head_valid    (q.head_valid),
    .heads         (heads),
    .step_valid    (step_valid),
    .init_load     (sof_take && new_epoch),
    .th_value      (th_value),
    .th_max        (ctx_cfg.th_max),
    .th_floor      (th_floor)
);

bind bs_adm_queue bs_adm_queue_sva #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_queue_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_en     (wr_en),
    .wr_scale  (wr_scale),
    .wr_entry  (wr_entry),
    .full      (full),
    .pop       (pop),
    .head_valid(head_valid),
    .head      (head),
    .stored    (stored),
    .occupancy (occupancy)
);
