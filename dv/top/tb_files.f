+incdir+dv/top
dv/top/bs_tb_sys_if.sv
dv/top/bs_tb_apb_if.sv
dv/top/bs_tb_axi_if.sv
dv/top/bs_tb_axis_if.sv
+define+BS_TB_TLM
+define+BS_TB_MATCH_TLM
dv/tlm/bs_tlm_pkg.sv
+incdir+dv/tlm
dv/tlm/bs_tlm_match_pkg.sv
dv/top/bs_tb_pkg.sv
dv/top/bs_tb_hold_probe.sv
dv/top/bs_tb_probes.sv
dv/top/bs_tb_store_probe.sv
dv/top/bs_tb_tap_probe.sv
dv/top/tb_top.sv
dv/top/bs_tb_dpi.cpp
