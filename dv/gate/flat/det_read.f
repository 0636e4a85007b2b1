rtl/pkg/bs_pkg.sv
-f rtl/det/files.f
-f rtl/det/sva.f
dv/gate/tb_det_read_gate.sv
