rtl/pkg/bs_pkg.sv
rtl/if/bs_int_if.sv
rtl/if/bs_wm_if.sv
rtl/if/bs_srd_if.sv
rtl/ram/bs_ram_1r1w.sv
rtl/ram/bs_ram_1r1w_mask.sv
rtl/ram/bs_ram_1r1w_pack.sv
rtl/ram/bs_ram_1r1w_small.sv
-f rtl/msr/files.f
-f rtl/msr/sva.f
dv/unit/msr/msr_model.sv
dv/unit/msr/tb_msr.sv
