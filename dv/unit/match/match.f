+incdir+dv/tlm
+incdir+dv/unit/match
rtl/pkg/bs_pkg.sv
rtl/if/bs_mtap_if.sv
rtl/if/bs_mentry_if.sv
rtl/ram/bs_ram_1r1w.sv
rtl/ram/bs_ram_1r1w_late.sv
-f rtl/match/files.f
-f rtl/match/sva.f
dv/tlm/bs_tlm_match_pkg.sv
dv/unit/match/tb_match.sv
