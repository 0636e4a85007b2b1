rtl/ori/bs_ori.sv
