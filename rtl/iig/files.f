rtl/iig/bs_iig_lb.sv
rtl/iig/bs_iig.sv
