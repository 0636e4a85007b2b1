-GNUM_ENGINES=1
-f rtl/bs_files.f
-f rtl/bs_sva.f
-f dv/top/tb_files.f
