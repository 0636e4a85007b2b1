-GMAX_W=1280
-f dv/unit/msr/files.f
