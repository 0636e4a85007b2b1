-GORIENT_EN=0
-f rtl/bs_files.f
