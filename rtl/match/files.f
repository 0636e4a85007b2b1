rtl/match/bs_match_pkg.sv
rtl/match/bs_match_capture.sv
rtl/match/bs_match_frames.sv
rtl/match/bs_match_insert.sv
rtl/match/bs_match_order.sv
rtl/match/bs_match_walk.sv
rtl/match/bs_match_dist.sv
rtl/match/bs_match_best.sv
rtl/match/bs_match_engine.sv
rtl/match/bs_match.sv
