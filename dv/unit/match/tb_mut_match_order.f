-f dv/unit/match/tb_match_table.f
dv/unit/match/tb_mut_match_order.sv
