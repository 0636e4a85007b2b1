-f rtl/bs_files.f
