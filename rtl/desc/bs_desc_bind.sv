// Checker binding of bs_desc.
bind bs_desc bs_desc_sva u_desc_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ori_valid    (ori_i.valid),
    .ori_ready    (ori_i.ready),
    .ori_lost     (ori_i.lost),
    .ori_upright  (ori_i.upright),
    .ori_point    (ori_i.point),
    .ori_slot     (ori_i.slot),
    .ori_cos      (ori_i.cos_a),
    .ori_sin      (ori_i.sin_a),
    .req_valid    (lane.req_valid),
    .req_v        (lane.req_v),
    .req_last     (lane.req_last),
    .rsp_valid    (lane.rsp_valid),
    .outstanding  (outstanding),
    .haar_done    (haar_done),
    .abort_valid  (abort_valid),
    .resolve_valid(resolve.valid),
    .vec_valid    (vec.valid),
    .vec_beat     (vec.beat)
);
