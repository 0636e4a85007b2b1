-f rtl/bs_upright.f
-f rtl/bs_sva.f
-f dv/top/tb_files.f
