// Checker binding of bs_engine.
bind bs_engine bs_engine_sva #(
    .ORIENT_EN(ORIENT_EN)
) u_engine_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .disp_valid   (disp.valid),
    .disp_ready   (disp.ready),
    .sii_done     (disp.sii_done),
    .ori_req_valid(ori_lane.req_valid),
    .busy         (busy),
    .disp_slot    (disp.slot),
    .rec_valid    (rec.valid),
    .rec_beat     (rec.beat),
    .rec_slot     (rec.slot),
    .abort_valid  (disp.abort_valid),
    .abort_slot   (disp.abort_slot),
    .resolve      (resolve)
);
