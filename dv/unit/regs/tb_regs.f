rtl/pkg/bs_pkg.sv
rtl/if/bs_mring_if.sv
-f rtl/regs/files.f
-f rtl/regs/sva.f
dv/unit/regs/tb_regs.sv
