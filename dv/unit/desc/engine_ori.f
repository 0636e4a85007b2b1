-f rtl/bs_files.f
-f rtl/desc/sva.f
-f rtl/norm/sva.f
-f rtl/engine/sva.f
-f rtl/ori/sva.f
-GENGINE_DUT=1
-GORIENT=1
dv/unit/desc/desc_tb_pkg.sv
dv/unit/desc/tb_desc.sv
