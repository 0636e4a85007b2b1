rtl/pkg/bs_pkg.sv
dv/tlm/bs_tlm_pkg.sv
dv/tlm/tb_tlm.sv
dv/tlm/bs_tlm_dpi.cpp
