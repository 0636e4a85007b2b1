rtl/pkg/bs_pkg.sv
rtl/if/bs_mtap_if.sv
rtl/if/bs_mentry_if.sv
rtl/ram/bs_ram_1r1w.sv
rtl/ram/bs_ram_1r1w_late.sv
rtl/match/bs_match_pkg.sv
rtl/match/bs_match_capture.sv
rtl/match/bs_match_frames.sv
rtl/match/bs_match_insert.sv
rtl/match/bs_match_order.sv
dv/unit/match/tb_match_table_engine.sv
rtl/match/bs_match.sv
rtl/match/bs_match_sva.sv
rtl/match/bs_match_bind.sv
dv/unit/match/tb_match_table_pkg.sv
dv/unit/match/tb_match_table.sv
