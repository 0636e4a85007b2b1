-GNUM_STREAMS=2
-GNUM_ENGINES=1
-GMAX_WIDTH=320
-GDET_LANES=1
-GMATCH_PTS=256
-f rtl/bs_files.f
