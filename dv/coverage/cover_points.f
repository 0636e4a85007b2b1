dv/coverage/bs_cov_ring.sv
dv/coverage/bs_cov_wr.sv
dv/coverage/bs_cov_top.sv
