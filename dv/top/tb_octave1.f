-f rtl/bs_octave1.f
-f rtl/bs_sva.f
-f dv/top/tb_files.f
