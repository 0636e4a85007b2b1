rtl/pkg/bs_pkg.sv
-f rtl/ori/files.f
-f rtl/ori/sva.f
dv/gate/tb_ori_haar_gate.sv
