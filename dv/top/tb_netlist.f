-GNUM_STREAMS=2
-GNUM_ENGINES=1
-GMAX_WIDTH=320
-GDET_LANES=1
-GMATCH_PTS=256
+define+BS_TB_NETLIST
rtl/pkg/bs_pkg.sv
syn/models/asap7_fakeram_models.sv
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
dv/top/tb_top.sv
dv/top/bs_tb_dpi.cpp
