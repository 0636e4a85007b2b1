rtl/pkg/bs_pkg.sv
rtl/if/bs_smp_if.sv
rtl/if/bs_ori_if.sv
-f rtl/ori/files.f
dv/unit/ori/tb_ori_pkg.sv
dv/unit/ori/tb_ori_cordic.sv
