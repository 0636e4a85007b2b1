rtl/pkg/bs_pkg.sv
-f rtl/det/files.f
dv/gate/tb_det_sched_gate.sv
