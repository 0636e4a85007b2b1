-f rtl/bs_files.f
-f rtl/norm/sva.f
dv/unit/desc/desc_tb_pkg.sv
dv/unit/desc/tb_norm.sv
