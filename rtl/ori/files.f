rtl/ori/bs_ori_tables_pkg.sv
rtl/ori/bs_ori_pkg.sv
rtl/ori/bs_ori_cordic.sv
rtl/ori/bs_ori_haar.sv
rtl/ori/bs_ori_weight.sv
rtl/ori/bs_ori_sector.sv
rtl/ori/bs_ori.sv
