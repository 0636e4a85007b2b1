rtl/pkg/bs_pkg.sv
rtl/match/bs_match_pkg.sv
rtl/if/bs_mentry_if.sv
rtl/match/bs_match_walk.sv
rtl/match/bs_match_dist.sv
rtl/match/bs_match_best.sv
rtl/match/bs_match_engine.sv
rtl/match/bs_match_engine_sva.sv
rtl/match/bs_match_engine_bind.sv
dv/unit/match/tb_match_engine_ram.sv
dv/unit/match/tb_match_engine_directed.sv
