rtl/pkg/bs_pkg.sv
dv/tlm/bs_tlm_pkg.sv
dv/tlm/tb_match_accuracy.sv
dv/tlm/bs_tlm_dpi.cpp
