rtl/ram/bs_ram_1r1w_mask.sv
rtl/iig/bs_iig_lb.sv
rtl/iig/bs_iig.sv
