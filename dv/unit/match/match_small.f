-GMATCH_PTS=16
-GMAX_WIDTH=320
-GMAX_HEIGHT=240
-f dv/unit/match/match.f
