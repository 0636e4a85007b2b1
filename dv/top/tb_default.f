-f rtl/bs_default.f
-f rtl/bs_sva.f
-f dv/top/tb_files.f
