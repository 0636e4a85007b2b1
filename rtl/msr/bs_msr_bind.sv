// Checker bindings of the store.
bind bs_msr_ring bs_msr_sva #(
    .ROWS(ROWS),
    .COLS(COLS)
) u_ring_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .bank_rd_en  (bank_rd_en),
    .bank_rd_addr(bank_rd_addr),
    .bank_wr_en  (bank_wr_en),
    .bank_wr_addr(bank_wr_addr),
    .adv         (adv),
    .adv_slot    (adv_slot),
    .done        (done),
    .done_live   (done_live),
    .done_slot   (done_slot),
    .done_frame  (done_frame),
    .done_row    (done_row),
    .rd_frame    (u_rd.s2_frame),
    .rd_row0     (u_rd.s2_row_phys[0]),
    .rd_row1     (u_rd.s2_row_phys[1]),
    .wr_valid    (wr_valid),
    .wr_slot     (wr_slot),
    .top_slot    (top_slot),
    .top_seq     (top_seq),
    .newest_seq  (newest_seq),
    .oldest_seq  (oldest_seq),
    .req_valid   (rd.req_valid),
    .rsp_valid   (rd.rsp_valid),
    .rd_valid    (u_rd.s2_valid),
    .rd_ok       (u_rd.row_ok),
    .rd_need     (u_rd.need),
    .rd_slot     (u_rd.s2_slot)
);

bind bs_msr_scale bs_msr_scale_sva u_scale_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .seq_active(seq_active),
    .line_adv  (line_adv_q),
    .flush_adv (flush_adv_q),
    .sii_done  (sii_done_q),
    .haar_done (haar_done),
    .smp_valid (u_haar.q_valid[1]),
    .line_smp  (smp_q),
    .replay_run(replay_run),
    .replay_adv(replay_adv),
    .clamp_step(u_haar.c_valid && u_haar.c_step.last && !u_haar.c_clamp),
    .in_sof    (in_sof),
    .in_eof    (in_eof),
    .open      (open)
);
