rtl/ori/bs_ori_sva.sv
