+incdir+dv/tlm
rtl/pkg/bs_pkg.sv
dv/tlm/bs_tlm_match_pkg.sv
dv/unit/match/tb_match_model.sv
