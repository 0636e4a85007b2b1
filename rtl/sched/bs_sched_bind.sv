// Checker binding of bs_sched.
bind bs_sched bs_sched_sva #(
    .NUM_STREAMS(NUM_STREAMS),
    .NUM_ENGINES(NUM_ENGINES)
) u_sched_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .halt       (halt),
    .head_valid (head_valid),
    .pop        (pop),
    .live       (live),
    .droppable  (droppable),
    .drop_next  (drop_next),
    .dispatch   (dispatch),
    .win_stream (win_stream),
    .win_scale  (win_scale),
    .d1_engine  (d1_engine),
    .win_slot   (win_slot),
    .d2_cand    (d2_cand),
    .slot_busy  (slot_busy),
    .eng_points (eng_points),
    .eng_ready  (eng_ready),
    .claim_valid(claim_valid),
    .claim_owner(claim_owner),
    .disp_valid (disp_valid),
    .disp_stream(disp_point.stream),
    .disp_scale (disp_point.scale),
    .haar_done  (haar_done),
    .haar_stream(haar_stream),
    .haar_scale (haar_scale),
    .backlog    (backlog),
    .frame_count(frame_count),
    .epoch_count(epoch_count)
);
