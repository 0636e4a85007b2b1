rtl/pkg/bs_pkg.sv
rtl/if/bs_claim_if.sv
rtl/if/bs_smp_if.sv
rtl/if/bs_srd_if.sv
-f rtl/sri/files.f
-f rtl/sri/sva.f
dv/gate/flat/bs_sri_flat.sv
dv/gate/tb_sri_gate.sv
