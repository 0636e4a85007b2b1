rtl/pkg/bs_pkg.sv
rtl/if/bs_mring_if.sv
-f rtl/regs/files.f
-f rtl/regs/sva.f
dv/gate/flat/bs_regs_flat.sv
dv/gate/tb_regs_gate.sv
