rtl/pkg/bs_pkg.sv
-f rtl/regs/files.f
-f rtl/regs/sva.f
dv/unit/regs/tb_regs.sv
