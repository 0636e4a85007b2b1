rtl/pkg/bs_pkg.sv
rtl/if/bs_smp_if.sv
rtl/if/bs_ori_if.sv
rtl/if/bs_srd_if.sv
rtl/if/bs_claim_if.sv
-f rtl/sri/files.f
-f rtl/ori/files.f
-f rtl/sri/sva.f
-f rtl/ori/sva.f
dv/unit/ori/tb_ori_pkg.sv
dv/unit/ori/tb_ori_store.sv
dv/unit/ori/tb_ori.sv
