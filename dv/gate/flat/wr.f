rtl/pkg/bs_pkg.sv
rtl/if/bs_rec_if.sv
rtl/if/bs_credit_if.sv
rtl/if/bs_mtap_if.sv
rtl/if/bs_mentry_if.sv
rtl/if/bs_mring_if.sv
rtl/ram/bs_ram_1r1w.sv
-f rtl/wr/files.f
-f rtl/wr/sva.f
dv/gate/flat/bs_wr_flat.sv
dv/gate/tb_wr_gate.sv
