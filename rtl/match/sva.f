rtl/match/bs_match_sva.sv
rtl/match/bs_match_bind.sv
