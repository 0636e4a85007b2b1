rtl/pkg/bs_pkg.sv
rtl/if/bs_vec_if.sv
rtl/if/bs_rec_if.sv
rtl/sri/bs_sri_pkg.sv
-f rtl/desc/files.f
-f rtl/norm/files.f
-f rtl/norm/sva.f
dv/gate/flat/bs_norm_flat.sv
dv/gate/tb_norm_gate.sv
