rtl/pkg/bs_pkg.sv
rtl/if/bs_mtap_if.sv
rtl/if/bs_mentry_if.sv
rtl/ram/bs_ram_1r1w.sv
rtl/ram/bs_ram_1r1w_late.sv
-f rtl/match/files.f
-f rtl/match/sva.f
dv/gate/flat/bs_match_flat.sv
dv/gate/tb_match_gate.sv
