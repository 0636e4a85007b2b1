rtl/pkg/bs_pkg.sv
rtl/if/bs_int_if.sv
rtl/if/bs_lb_if.sv
rtl/ram/bs_ram_1r1w.sv
rtl/ram/bs_ram_1r1w_mask.sv
-f rtl/iig/files.f
-f rtl/iig/sva.f
dv/gate/flat/bs_iig_flat.sv
dv/gate/tb_iig_gate.sv
