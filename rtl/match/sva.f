rtl/match/bs_match_engine_sva.sv
rtl/match/bs_match_engine_bind.sv
rtl/match/bs_match_sva.sv
rtl/match/bs_match_bind.sv
