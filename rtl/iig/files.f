rtl/iig/bs_iig.sv
