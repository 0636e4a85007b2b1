rtl/pkg/bs_pkg.sv
rtl/if/bs_srd_if.sv
rtl/ram/bs_ram_1r1w.sv
rtl/ram/bs_ram_1r1w_mask.sv
rtl/ram/bs_ram_1r1w_pack.sv
rtl/ram/bs_ram_1r1w_small.sv
-f rtl/msr/files.f
dv/gate/flat/bs_msr_scale_flat.sv
dv/gate/tb_msr_scale_gate.sv
