-f rtl/bs_layout.f
-f rtl/bs_sva.f
-f dv/top/tb_files.f
