-GNUM_STREAMS=2
-GNUM_ENGINES=1
-f dv/unit/wr/tb_wr.f
