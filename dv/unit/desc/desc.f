-f rtl/bs_files.f
-f rtl/desc/sva.f
-f rtl/norm/sva.f
-f rtl/engine/sva.f
dv/unit/desc/desc_tb_pkg.sv
dv/unit/desc/tb_desc.sv
