rtl/pkg/bs_pkg.sv
rtl/match/bs_match_pkg.sv
rtl/match/bs_match_dist.sv
dv/gate/tb_match_dist_gate.sv
