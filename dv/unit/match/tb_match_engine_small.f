-GNUM_STREAMS=2
-GMAX_WIDTH=320
-GMATCH_PTS=256
-f dv/unit/match/tb_match_engine.f
