dv/coverage/bs_cov_ring.sv
dv/coverage/bs_cov_wr.sv
dv/coverage/bs_cov_top.sv
dv/coverage/bs_cov_match.sv
dv/coverage/bs_cov_match_walk.sv
dv/coverage/bs_cov_match_best.sv
