rtl/pkg/bs_pkg.sv
-f rtl/regs/files.f
-f rtl/regs/sva.f
dv/gate/tb_regs_gate.sv
